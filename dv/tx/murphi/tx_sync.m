-- Sync link between transmit sequencer instances

const
  NI: 3;            -- instances, 0 is the master
  NE: 2;            -- event indices on a page, the wrap stands for 255 to 0
  HITS: 1;          -- aborts, resets, faults, overruns and slave clears in one trace
  HIT_WINDOW: 0;    -- above 0, a later one only up to this many cycles after the first halt
  FRAMES_MAX: 1;    -- FRAMES takes the values 0 to FRAMES_MAX
  BAD_MAX: 1;       -- 1 also checks a run whose event 0 of page 1 is out of range
  FRAME_FIRST: 0;
  PAGE_START: 0;

type
  inst_t: 0..NI-1;
  ev_t: 0..NE-1;
  page_t: 0..1;
  tick_t: 0..NI+1;   -- the instance whose own timing ends this cycle, NI the PRI, NI+1 none
  st_t: enum { IDLE, ARMED, ACTIVE, STOPPING };
  prep_t: enum { NOPREP, WORD, FETCH, CALC, READY };
  cmd_t: enum { NONE, PREPARE, START, STOP };
  act_t: enum { A_NONE, A_RUNSET, A_RUNCLR, A_ABORT, A_FLIP, A_RESET, A_FAULT, A_OVERRUN };

  event_r: record
    page: page_t;
    idx: ev_t;
    parity: boolean;
  end;

  inst_r: record
    st: st_t;
    run: boolean;
    rst: 0..4;        -- 4 to 2 in reset, 1 the first cycle out of it
    hout: boolean;
    fault: 0..6;      -- 1 2 synchronizer, 3 4 level, 5 6 clear held
    prep: prep_t;
    pev: event_r;
    page: page_t;
    parity: boolean;
    go: boolean;      -- the internal start is issued in this cycle
    stp: 0..2;        -- cycles from the internal start to the ports
    sev: event_r;
    live: boolean;    -- the started event may drive the ports
    lev: event_r;
    clamp: 0..2;
    synerr: boolean;  -- an unexpected word halts in this cycle
    ignored: boolean; -- a word was ignored because the instance has halted
    hin: boolean;     -- halt_in was seen last cycle and halts in this one
    started: boolean;
    shown: boolean;
    killed: boolean;
  end;

  master_r: record
    cmd: cmd_t;       -- sync_out in this cycle
    frame: boolean;
    page: page_t;
    idx: ev_t;
    rep: 0..1;        -- repeats left after the prepared event
    kframe: boolean;  -- the prepared event opens a frame
    flip: boolean;
    frames: 0..1;
    since: 0..3;      -- cycles since the prepare word
    first: boolean;
  end;

var
  inst: array [inst_t] of inst_r;
  m: master_r;
  frames_limit: 0..1;
  bad: 0..1;          -- 1 marks event 0 of page 1 out of range
  hits: 0..HITS;
  since_halt: 0..3;   -- cycles since the first halt of the run, 0 none
  hands_off: boolean;

-- Descriptor tables, the same in every instance

function repeats(p: page_t; i: ev_t): 0..1;
begin
  if p = 0 & i = 0 then return 1; end;
  return 0;
end;

function last_in_frame(p: page_t; i: ev_t): boolean;
begin
  if p = 0 then return i = 1; end;
  return i = 0;
end;

function out_of_range(p: page_t; i: ev_t): boolean;
begin
  return bad = 1 & p = 1 & i = 0;
end;

function ticks(t: tick_t; n: 0..NI): boolean;
begin
  return t = n;
end;

-- Skip a tick that changes nothing, so each step fires once

function useful_tick(t: tick_t): boolean;
begin
  if t < NI then
    return inst[t].prep = CALC | inst[t].st = STOPPING | inst[t].fault = 4;
  end;
  if t = NI then
    return inst[0].st = ACTIVE & inst[0].prep = READY & m.cmd = NONE & !m.first;
  end;
  return true;
end;

function exempt(i: inst_t): boolean;
begin
  return inst[i].rst != 0 | inst[i].fault != 0;
end;

function same_event(a: event_r; b: event_r): boolean;
begin
  return a.page = b.page & a.idx = b.idx & a.parity = b.parity;
end;

function quiet(): boolean;
begin
  for i: inst_t do
    if inst[i].st = ACTIVE | inst[i].st = STOPPING | inst[i].live |
       inst[i].stp != 0 | inst[i].go | inst[i].clamp != 0 |
       inst[i].rst != 0 | inst[i].fault != 0 then
      return false;
    end;
  end;
  return true;
end;

-- Clear one instance to its reset values

procedure clear_inst(var x: inst_r);
begin
  x.st := IDLE;
  x.run := false;
  x.rst := 0;
  x.hout := false;
  x.fault := 0;
  x.prep := NOPREP;
  undefine x.pev;
  x.page := PAGE_START;
  x.parity := false;
  x.go := false;
  x.stp := 0;
  undefine x.sev;
  x.live := false;
  undefine x.lev;
  x.clamp := 0;
  x.synerr := false;
  x.ignored := false;
  x.hin := false;
  x.started := false;
  x.shown := false;
  x.killed := false;
end;

procedure clear_master(var y: master_r);
begin
  y.cmd := NONE;
  undefine y.frame;
  undefine y.page;
  undefine y.idx;
  undefine y.rep;
  undefine y.kframe;
  y.flip := false;
  undefine y.frames;
  undefine y.since;
  undefine y.first;
end;

ruleset f: 0..FRAMES_MAX; b: 0..BAD_MAX do
  startstate "idle"
    for i: inst_t do
      clear_inst(inst[i]);
    end;
    clear_master(m);
    frames_limit := f;
    bad := b;
    hits := 0;
    since_halt := 0;
    hands_off := false;
  endstartstate;
end;

rule "hands off"
  !hands_off
==>
  hands_off := true;
endrule;

-- One clock cycle of every instance

ruleset a: act_t; w: inst_t; t: tick_t do
  rule "cycle"
    (!hands_off | a = A_NONE) & useful_tick(t) &
    ((a != A_NONE & a != A_FLIP) | w = 0) &
    ((a != A_ABORT & a != A_RESET & a != A_FAULT & a != A_OVERRUN) | hits < HITS) &
    ((a != A_ABORT & a != A_RESET & a != A_FAULT & a != A_OVERRUN &
      !(a = A_RUNCLR & w != 0 & inst[w].st = ACTIVE)) |
     hits = 0 | HIT_WINDOW = 0 | (since_halt >= 1 & since_halt <= HIT_WINDOW)) &
    (a != A_FAULT | inst[w].fault = 0) &
    (a != A_RESET | inst[w].rst = 0) &
    (a != A_OVERRUN | (inst[w].st = ACTIVE & inst[w].prep = CALC)) &
    (a != A_RUNCLR | w = 0 | inst[w].st != ACTIVE | hits < HITS)
  ==>
  var
    old: array [inst_t] of inst_r;
    om: master_r;
    nxt: array [inst_t] of inst_r;
    nm: master_r;
    hout: array [inst_t] of boolean;
    inres: array [inst_t] of boolean;
    halt_in: array [inst_t] of boolean;
    ready_in: boolean;
    rearm: array [inst_t] of boolean;
    all_ready: boolean;
    halting: array [inst_t] of boolean;
    fast: array [inst_t] of boolean;
    expected: boolean;
    any_halt: boolean;
    nextev: event_r;
    nrep: 0..1;
    nframe: boolean;
    stop: boolean;
    run_now: boolean;
    flip_now: boolean;
    flip_used: boolean;
  begin
    old := inst;
    om := m;

    -- Apply reset and the fault clear at once
    if a = A_RESET then
      clear_inst(old[w]);
      old[w].rst := 4;
      old[w].hout := true;
      if w = 0 then clear_master(om); end;
      hits := hits + 1;
    end;
    if a = A_FAULT then
      old[w].fault := 1;
      old[w].live := false;
      undefine old[w].lev;
      hits := hits + 1;
    end;

    -- Sample the link in this cycle
    for i: inst_t do
      inres[i] := old[i].rst >= 2;
      hout[i] := inres[i] | old[i].hout;
    end;
    ready_in := true;
    for i: inst_t do
      halt_in[i] := false;
      for j: inst_t do
        if j != i & hout[j] then halt_in[i] := true; end;
      end;
      if i != 0 & !(!inres[i] & (old[i].st = ARMED | (old[i].st = ACTIVE & old[i].prep = READY))) then
        ready_in := false;
      end;
    end;
    all_ready := true;
    for i: inst_t do
      if !inres[i] & old[i].st = ACTIVE & old[i].prep != READY then all_ready := false; end;
    end;

    -- Decide the halts of this cycle
    any_halt := false;
    for i: inst_t do
      halting[i] := false;
      fast[i] := false;
      if !inres[i] then
        if old[i].synerr then halting[i] := true; end;
        if a = A_ABORT & w = i & (old[i].run | old[i].st != IDLE) then halting[i] := true; end;
        if a = A_RUNCLR & w = i & i != 0 & old[i].st = ACTIVE then halting[i] := true; end;
        if old[i].fault = 3 & old[i].st != IDLE then halting[i] := true; end;
        if a = A_OVERRUN & w = i then halting[i] := true; end;
        if old[i].st = ACTIVE & old[i].prep = FETCH then
          if out_of_range(old[i].pev.page, old[i].pev.idx) then halting[i] := true; end;
        end;
        if old[i].hin then
          halting[i] := true;
          fast[i] := true;
        end;
      end;
      if halting[i] then any_halt := true; end;
    end;
    if a = A_ABORT | (a = A_RUNCLR & w != 0 & old[w].st = ACTIVE) | a = A_OVERRUN then
      hits := hits + 1;
    end;

    -- Advance the pipelines
    nxt := old;
    for i: inst_t do
      nxt[i].started := false;
      nxt[i].shown := false;
      nxt[i].killed := false;
      nxt[i].synerr := false;
      nxt[i].ignored := false;
      nxt[i].hin := !inres[i] & (old[i].st = ACTIVE | old[i].st = STOPPING) & halt_in[i];
      nxt[i].go := false;

      if old[i].stp = 1 then
        nxt[i].stp := 0;
        nxt[i].live := true;
        nxt[i].lev := old[i].sev;
        nxt[i].shown := true;
        undefine nxt[i].sev;
      elsif old[i].stp = 2 then
        nxt[i].stp := 1;
      end;
      if old[i].go & !halting[i] then
        nxt[i].stp := 2;
        nxt[i].started := true;
      end;
      if old[i].go & halting[i] then
        undefine nxt[i].sev;
      end;

      if old[i].clamp = 1 then
        nxt[i].killed := old[i].live | old[i].stp = 1;
        nxt[i].clamp := 0;
        nxt[i].live := false;
        undefine nxt[i].lev;
        nxt[i].stp := 0;
        nxt[i].shown := false;
        undefine nxt[i].sev;
      elsif old[i].clamp = 2 then
        nxt[i].clamp := 1;
      end;

      switch old[i].prep
      case WORD:
        nxt[i].prep := FETCH;
      case FETCH:
        nxt[i].prep := CALC;
      case CALC:
        if ticks(t, i) then nxt[i].prep := READY; end;
      else
      end;

      if old[i].st = STOPPING & ticks(t, i) & old[i].stp = 0 & !old[i].go then
        nxt[i].st := IDLE;
        nxt[i].run := false;
        nxt[i].live := false;
        undefine nxt[i].lev;
      end;

      switch old[i].fault
      case 1, 2, 3, 5:
        nxt[i].fault := old[i].fault + 1;
      case 4:
        if ticks(t, i) then nxt[i].fault := 5; end;
      case 6:
        nxt[i].fault := 0;
      else
      end;
      if old[i].fault != 0 then
        nxt[i].live := false;
        undefine nxt[i].lev;
        nxt[i].stp := 0;
        undefine nxt[i].sev;
        nxt[i].shown := false;
      end;

      if old[i].rst > 0 then
        nxt[i].rst := old[i].rst - 1;
        if old[i].rst = 1 then nxt[i].hout := false; end;
      end;
    end;

    -- Ignore words on a halted instance until the setting of CTRL.run reaches it
    for i: inst_t do
      rearm[i] := a = A_RUNSET & w = i & old[i].st = IDLE &
                  old[i].fault != 3 & old[i].fault != 4;
    end;

    -- Act on the sync word
    nm := om;
    if om.cmd != NONE & !inres[0] then
      for i: inst_t do
        if !inres[i] & !halting[i] & old[i].hout & !rearm[i] then
          nxt[i].ignored := true;
        elsif !inres[i] & !halting[i] then
          switch om.cmd
          case PREPARE:
            if i = 0 then
              expected := old[i].st = ACTIVE & old[i].prep = NOPREP;
            else
              expected := old[i].st = ARMED & !(a = A_RUNCLR & w = i);
            end;
          case START:
            expected := old[i].st = ACTIVE & old[i].prep = READY;
          case STOP:
            expected := old[i].st = ACTIVE;
          else
            expected := false;
          end;

          if !expected then
            assert i != 0 "the master does not expect its own word";
            nxt[i].synerr := true;
          else
            switch om.cmd
            case PREPARE:
              nxt[i].st := ACTIVE;
              nxt[i].prep := WORD;
              nxt[i].pev.page := om.page;
              nxt[i].pev.idx := om.idx;
              nxt[i].pev.parity := false;
              nxt[i].page := om.page;
            case START:
              nxt[i].go := true;
              nxt[i].sev := old[i].pev;
              nxt[i].sev.parity := old[i].parity;
              nxt[i].parity := !old[i].parity;
              nxt[i].prep := WORD;
              nxt[i].pev.page := om.page;
              nxt[i].pev.idx := om.idx;
              nxt[i].page := om.page;
            case STOP:
              nxt[i].st := STOPPING;
              nxt[i].prep := NOPREP;
              undefine nxt[i].pev;
            else
            end;
          end;
        end;
      end;
    end;

    -- Let the master decide its next word, seeing the host pulse of this cycle
    run_now := old[0].run;
    if w = 0 & a = A_RUNCLR then run_now := false; end;
    flip_now := om.flip | (a = A_FLIP & old[0].run);
    flip_used := false;
    nm.cmd := NONE;
    undefine nm.frame;
    undefine nm.page;
    undefine nm.idx;
    if !inres[0] & !halting[0] then
      if old[0].st = ARMED & run_now & ready_in & !halt_in[0] & old[0].fault = 0 then
        nm.cmd := PREPARE;
        nm.page := PAGE_START;
        nm.idx := FRAME_FIRST;
        nm.rep := repeats(PAGE_START, FRAME_FIRST);
        nm.kframe := true;
        nm.frames := 0;
        nm.since := 0;
        nm.first := true;
        nxt[0].st := ACTIVE;
        since_halt := 0;
      elsif old[0].st = ACTIVE & old[0].prep = READY & om.cmd = NONE & !old[0].go & old[0].stp = 0 &
            ((om.first & om.since = 3 & ready_in & !halt_in[0]) |
             (!om.first & ticks(t, NI) & all_ready)) then
        stop := om.kframe & (!run_now | (frames_limit != 0 & om.frames >= frames_limit));
        if stop then
          nm.cmd := STOP;
        else
          if om.rep > 0 then
            nextev := old[0].pev;
            nrep := om.rep - 1;
            nframe := false;
          elsif last_in_frame(old[0].pev.page, old[0].pev.idx) then
            nextev.page := old[0].pev.page;
            if flip_now then
              nextev.page := 1 - old[0].pev.page;
              nm.flip := false;
              flip_used := true;
            end;
            nextev.idx := FRAME_FIRST;
            nrep := repeats(nextev.page, FRAME_FIRST);
            nframe := true;
          else
            nextev.page := old[0].pev.page;
            nextev.idx := (old[0].pev.idx + 1) % NE;
            nrep := repeats(nextev.page, nextev.idx);
            nframe := false;
          end;
          nm.cmd := START;
          nm.frame := om.kframe;
          nm.page := nextev.page;
          nm.idx := nextev.idx;
          nm.rep := nrep;
          nm.kframe := nframe;
          nm.first := false;
          if om.kframe & om.frames < 1 then nm.frames := om.frames + 1; end;
        end;
      end;
    end;
    if nm.cmd = NONE & old[0].st = ACTIVE & !isundefined(om.since) then
      if om.since < 3 then nm.since := om.since + 1; end;
    end;

    -- Apply the host writes
    if !inres[w] then
      switch a
      case A_RUNSET:
        if old[w].fault != 3 & old[w].fault != 4 & old[w].st != STOPPING then
          nxt[w].run := true;
          if old[w].st = IDLE & !halting[w] then
            nxt[w].st := ARMED;
            nxt[w].hout := false;
            nxt[w].page := PAGE_START;
            nxt[w].parity := false;
          end;
        end;
      case A_RUNCLR:
        nxt[w].run := false;
        if old[w].st = ARMED then
          nxt[w].st := IDLE;
        end;
      case A_FLIP:
        if old[0].run & !flip_used then nm.flip := true; end;
      else
      end;
    end;

    -- Apply the halts
    for i: inst_t do
      if halting[i] then
        nxt[i].st := IDLE;
        nxt[i].run := false;
        nxt[i].hout := true;
        nxt[i].prep := NOPREP;
        undefine nxt[i].pev;
        nxt[i].go := false;
        nxt[i].synerr := false;
        if fast[i] then
          nxt[i].killed := old[i].live | old[i].stp = 1;
          nxt[i].live := false;
          undefine nxt[i].lev;
          nxt[i].stp := 0;
          undefine nxt[i].sev;
          nxt[i].shown := false;
          nxt[i].clamp := 0;
        elsif nxt[i].clamp = 0 & (nxt[i].live | nxt[i].stp != 0) then
          nxt[i].clamp := 2;
        end;

        -- Clamp from j + 2 on halt_in seen in j, also in a halt of its own in j
        if !fast[i] & nxt[i].hin & nxt[i].clamp = 2 then
          nxt[i].clamp := 1;
        end;
        nxt[i].hin := false;
        if i = 0 then
          clear_master(nm);
        end;
      end;
    end;
    if a = A_RESET then
      any_halt := true;
    end;
    if any_halt & since_halt = 0 then
      since_halt := 1;
    elsif since_halt = 1 | since_halt = 2 then
      since_halt := since_halt + 1;
    end;

    -- Drop the idle fields
    for i: inst_t do
      if nxt[i].prep = NOPREP then undefine nxt[i].pev; end;
      if !nxt[i].go & nxt[i].stp = 0 then undefine nxt[i].sev; end;
      if !nxt[i].live then undefine nxt[i].lev; end;
    end;
    if nxt[0].st != ACTIVE then
      undefine nm.rep;
      undefine nm.kframe;
      undefine nm.frames;
      undefine nm.since;
      undefine nm.first;
    end;
    if nxt[0].st = IDLE then
      nm.flip := false;
    end;

    inst := nxt;
    m := nm;
  endrule;
end;

-- Properties

invariant "every instance shows a start in the same cycle"
  forall i: inst_t do forall j: inst_t do
    (inst[i].shown & !exempt(i) & !exempt(j)) ->
      (inst[j].shown & same_event(inst[i].lev, inst[j].lev))
  end end;

invariant "every instance clamps in the same cycle"
  forall i: inst_t do forall j: inst_t do
    (inst[i].killed & !exempt(i) & !exempt(j)) -> !inst[j].live
  end end;

invariant "the ports show one event"
  forall i: inst_t do forall j: inst_t do
    (inst[i].live & inst[j].live & !exempt(i) & !exempt(j)) ->
      same_event(inst[i].lev, inst[j].lev)
  end end;

invariant "every instance fetches the event the master names"
  forall i: inst_t do forall j: inst_t do
    (!exempt(i) & !exempt(j) & inst[i].st = ACTIVE & inst[j].st = ACTIVE &
     !inst[i].synerr & !inst[j].synerr &
     (inst[i].prep = WORD | inst[i].prep = FETCH)) ->
      (inst[j].prep = inst[i].prep &
       inst[j].pev.page = inst[i].pev.page & inst[j].pev.idx = inst[i].pev.idx &
       inst[j].page = inst[i].page)
  end end;

invariant "no event reaches the ports after a halt"
  forall i: inst_t do
    inst[i].shown -> since_halt != 3
  end;

invariant "a stop reaches every instance in the same cycle"
  forall i: inst_t do forall j: inst_t do
    (!exempt(i) & !exempt(j) & inst[i].st = STOPPING & !inst[j].synerr) ->
      inst[j].st != ACTIVE
  end end;

cover "an internal start on some instances only"
  exists i: inst_t do exists j: inst_t do
    !exempt(i) & !exempt(j) & inst[i].started & !inst[j].started
  end end;

cover "a halted slave ignores a word"
  exists i: inst_t do inst[i].ignored end;

cover "a flip reaches the ports"
  exists i: inst_t do inst[i].live & inst[i].lev.page = 1 end;

cover "a repeat reaches the ports"
  exists i: inst_t do inst[i].live & inst[i].lev.idx = 0 & inst[i].lev.parity end;

cover "a reset while an event plays elsewhere"
  exists i: inst_t do exists j: inst_t do inst[i].rst >= 2 & inst[j].live end end;

cover "a fault while an event plays elsewhere"
  exists i: inst_t do exists j: inst_t do i != j & inst[i].fault != 0 & inst[j].live end end;

cover "a run stops"
  exists i: inst_t do inst[i].st = STOPPING end;

liveness "the link reaches a start or rest"
  hands_off & (quiet() | exists i: inst_t do inst[i].shown end);

liveness "armed instances reach a start"
  hands_off &
  ((exists i: inst_t do inst[i].shown end) |
   (exists i: inst_t do (inst[i].st != ARMED & inst[i].st != ACTIVE) | inst[i].hout end));
