-- Start pipeline of the master and one slave

const
  PRI: 8;           -- stands for 512 and more, the window T - 6 to T + 1 is exact
  DECIDE: 3;        -- T - 5 with T at position 0
  READY_AT: 2;      -- delays ready, well after the fetch at T - 2
  MASTER: 0;
  SLAVE: 1;

type
  side_t: 0..1;
  pos_t: 0..PRI-1;
  page_t: 0..1;
  ev_t: 0..1;
  age_t: 0..7;
  st_t: enum { IDLE, ACTIVE, STOPPING };
  cmd_t: enum { NONE, START, STOP };
  in_t: enum { I_NONE, I_FLIP, I_RUNCLR, I_ABORT_M, I_ABORT_S, I_HALT_IN };

  event_r: record
    page: page_t;
    idx: ev_t;
    parity: boolean;
  end;

  side_r: record
    st: st_t;
    pev: event_r;     -- prepared event, delays ready at READY_AT
    page: page_t;     -- page in use
    parity: boolean;
    go: boolean;      -- internal start in this cycle
    sev: event_r;
    stp: 0..2;
    live: boolean;
    lev: event_r;
    fetch: boolean;   -- descriptor fetch in this cycle
    clamp: 0..2;
    hout: boolean;
    hin: boolean;
    started: boolean;
    shown: boolean;
    killed: boolean;
  end;

var
  pos: pos_t;
  s: array [side_t] of side_r;
  cmd: cmd_t;         -- sync_out in this cycle
  wev: event_r;       -- event named by the word
  wframe: boolean;
  run: boolean;
  flip: boolean;
  rep: 0..1;
  kframe: boolean;
  ext_halt: boolean;  -- halt_out of a third instance
  used: array [in_t] of boolean;
  pulse_age: array [in_t] of age_t;   -- cycles since the pulse, 7 none or long ago
  pulse_page: page_t;                 -- page in use when the flip pulse arrived
  flip_frames: 0..2;                  -- frame choices since the flip pulse

function repeats(p: page_t; i: ev_t): 0..1;
begin
  if p = 0 & i = 0 then return 1; end;
  return 0;
end;

function last_in_frame(p: page_t; i: ev_t): boolean;
begin
  return p = 1 | i = 1;
end;

function same_event(a: event_r; b: event_r): boolean;
begin
  return a.page = b.page & a.idx = b.idx & a.parity = b.parity;
end;

ruleset p0: pos_t; e0: ev_t; pg: page_t do
  startstate "running"
    pos := p0;
    for i: side_t do
      s[i].st := ACTIVE;
      s[i].pev.page := pg;
      s[i].pev.idx := e0;
      s[i].pev.parity := false;
      s[i].page := pg;
      s[i].parity := false;
      s[i].go := false;
      undefine s[i].sev;
      s[i].stp := 0;
      s[i].live := false;
      undefine s[i].lev;
      s[i].fetch := false;
      s[i].clamp := 0;
      s[i].hout := false;
      s[i].hin := false;
      s[i].started := false;
      s[i].shown := false;
      s[i].killed := false;
    end;
    cmd := NONE;
    undefine wev;
    undefine wframe;
    run := true;
    flip := false;
    rep := 0;
    kframe := e0 = 0;
    ext_halt := false;
    for k: in_t do
      used[k] := false;
      pulse_age[k] := 7;
    end;
    undefine pulse_page;
    undefine flip_frames;
  endstartstate;
end;

-- One clock cycle, the input being the pulse that reaches the sequencers in it

ruleset inp: in_t do
  rule "cycle"
    (inp = I_NONE | !used[inp]) & (s[MASTER].st != IDLE | s[SLAVE].st != IDLE | s[MASTER].clamp != 0 |
      s[SLAVE].clamp != 0 | s[MASTER].stp != 0 | s[SLAVE].stp != 0 | s[MASTER].live | s[SLAVE].live)
  ==>
  var
    o: array [side_t] of side_r;
    n: array [side_t] of side_r;
    halt_in: array [side_t] of boolean;
    halting: array [side_t] of boolean;
    fast: array [side_t] of boolean;
    run_now: boolean;
    flip_now: boolean;
    next_ev: event_r;
    nrep: 0..1;
    nframe: boolean;
  begin
    o := s;
    n := s;
    if inp != I_NONE then
      used[inp] := true;
    end;
    for k: in_t do
      if k = inp then
        pulse_age[k] := 0;
      elsif pulse_age[k] < 7 then
        pulse_age[k] := pulse_age[k] + 1;
      end;
    end;
    if inp = I_HALT_IN then ext_halt := true; end;

    -- Sample halt_in
    halt_in[MASTER] := o[SLAVE].hout | ext_halt;
    halt_in[SLAVE] := o[MASTER].hout | ext_halt;

    -- Decide the halts
    for i: side_t do
      halting[i] := false;
      fast[i] := false;
      if o[i].st != IDLE then
        if (inp = I_ABORT_M & i = MASTER) | (inp = I_ABORT_S & i = SLAVE) then
          halting[i] := true;
        end;
        if o[i].hin then
          halting[i] := true;
          fast[i] := true;
        end;
      end;
    end;

    -- Advance the start and clamp pipelines
    for i: side_t do
      n[i].started := false;
      n[i].shown := false;
      n[i].killed := false;
      n[i].fetch := false;
      n[i].go := false;
      n[i].hin := o[i].st != IDLE & halt_in[i];
      if o[i].stp = 1 then
        n[i].stp := 0;
        n[i].live := true;
        n[i].lev := o[i].sev;
        n[i].shown := true;
      elsif o[i].stp = 2 then
        n[i].stp := 1;
      end;
      if o[i].go & !halting[i] then
        n[i].stp := 2;
        n[i].started := true;
        n[i].fetch := true;
      end;
      if o[i].clamp = 1 then
        n[i].killed := o[i].live | o[i].stp = 1;
        n[i].clamp := 0;
        n[i].live := false;
        n[i].stp := 0;
        n[i].shown := false;
      elsif o[i].clamp = 2 then
        n[i].clamp := 1;
      end;
    end;

    -- Act on the sync word, the master included
    if cmd != NONE then
      for i: side_t do
        if !halting[i] & o[i].st != IDLE then
          if cmd = START then
            assert o[i].st = ACTIVE "a start word meets an instance that is not active";
            assert pos = DECIDE + 1 "a start word off the T - 4 cycle";
            n[i].go := true;
            n[i].sev := o[i].pev;
            n[i].sev.parity := o[i].parity;
            n[i].parity := !o[i].parity;
            n[i].pev.page := wev.page;
            n[i].pev.idx := wev.idx;
            n[i].page := wev.page;
          else
            assert o[i].st = ACTIVE "a stop word meets an instance that is not active";
            n[i].st := STOPPING;
          end;
        end;
      end;
    end;

    -- Decide the master's word at T - 5, seeing the pulse of this cycle
    if inp = I_FLIP & run then
      pulse_page := o[MASTER].page;
      flip_frames := 0;
    end;
    run_now := run & inp != I_RUNCLR;
    flip_now := flip | (inp = I_FLIP & run);
    cmd := NONE;
    undefine wev;
    undefine wframe;
    if !halting[MASTER] & o[MASTER].st = ACTIVE & pos = DECIDE then
      if kframe & !run_now then
        cmd := STOP;
      else
        if rep > 0 then
          next_ev := o[MASTER].pev;
          nrep := rep - 1;
          nframe := false;
        elsif last_in_frame(o[MASTER].pev.page, o[MASTER].pev.idx) then
          next_ev.page := o[MASTER].pev.page;
          if flip_now then
            next_ev.page := 1 - o[MASTER].pev.page;
            flip_now := false;
          end;
          next_ev.idx := 0;
          nrep := repeats(next_ev.page, 0);
          nframe := true;
          if !isundefined(flip_frames) then
            if flip_frames = 0 then
              assert next_ev.page != pulse_page "a flip misses the first frame choice at or after its pulse";
            end;
            if flip_frames < 2 then flip_frames := flip_frames + 1; end;
          end;
        else
          next_ev.page := o[MASTER].pev.page;
          next_ev.idx := 1;
          nrep := repeats(next_ev.page, 1);
          nframe := false;
        end;
        cmd := START;
        wev := next_ev;
        wev.parity := false;
        wframe := kframe;
        rep := nrep;
        kframe := nframe;
      end;
    end;
    flip := flip_now;
    run := run_now;

    -- Apply the halts
    for i: side_t do
      if halting[i] then
        n[i].st := IDLE;
        n[i].hout := true;
        n[i].go := false;
        if fast[i] then
          n[i].killed := o[i].live | o[i].stp = 1;
          n[i].live := false;
          n[i].stp := 0;
          n[i].shown := false;
          n[i].clamp := 0;
        elsif n[i].clamp = 0 & (n[i].live | n[i].stp != 0) then
          n[i].clamp := 2;
        end;
        -- Clamp from j + 2 on halt_in seen in j, also in a halt of its own in j
        if !fast[i] & n[i].hin & n[i].clamp = 2 then
          n[i].clamp := 1;
        end;
        n[i].hin := false;
        if i = MASTER then
          cmd := NONE;
          undefine wev;
          undefine wframe;
          flip := false;
          run := false;
        end;
      end;
    end;

    -- End a stop once the last event is over, at T
    for i: side_t do
      if o[i].st = STOPPING & pos = PRI - 1 then
        n[i].st := IDLE;
        n[i].live := false;
      end;
      if !n[i].live then undefine n[i].lev; end;
      if !n[i].go & n[i].stp = 0 then undefine n[i].sev; end;
      if n[i].st = IDLE then undefine n[i].pev; end;
    end;

    s := n;
    pos := (pos + 1) % PRI;
  endrule;
end;

-- Properties

invariant "both instances show a start in the same cycle"
  (s[MASTER].shown = s[SLAVE].shown) &
  (s[MASTER].shown -> same_event(s[MASTER].lev, s[SLAVE].lev));

invariant "both instances clamp in the same cycle"
  (s[MASTER].killed -> !s[SLAVE].live) & (s[SLAVE].killed -> !s[MASTER].live);

invariant "both running instances fetch the same descriptor"
  (s[MASTER].st != IDLE & s[SLAVE].st != IDLE) ->
    ((s[MASTER].fetch = s[SLAVE].fetch) &
     (s[MASTER].fetch -> (s[MASTER].pev.page = s[SLAVE].pev.page & s[MASTER].pev.idx = s[SLAVE].pev.idx)));

invariant "the fetched page is in use from the start word on"
  forall i: side_t do
    s[i].fetch -> (s[i].page = s[i].pev.page & pos = DECIDE + 3)
  end;

invariant "an abort cancels the starts of its instance from w + 1"
  (pulse_age[I_ABORT_M] < 7 -> !s[MASTER].started) &
  (pulse_age[I_ABORT_S] < 7 -> !s[SLAVE].started);

invariant "an abort clamps every instance from w + 4"
  forall i: side_t do
    ((pulse_age[I_ABORT_M] >= 2 & pulse_age[I_ABORT_M] < 7) |
     (pulse_age[I_ABORT_S] >= 2 & pulse_age[I_ABORT_S] < 7)) -> !s[i].live
  end;

invariant "halt_in cancels starts from j + 1 and clamps from j + 2"
  forall i: side_t do
    (pulse_age[I_HALT_IN] >= 1 & pulse_age[I_HALT_IN] < 7) -> (!s[i].live & !s[i].started)
  end;

cover "an abort meets a start"
  pulse_age[I_ABORT_M] < 3 & exists i: side_t do s[i].shown end;

cover "a flip reaches the ports"
  exists i: side_t do s[i].live & s[i].lev.page != s[i].page end;
