// Fire unit testbench

module tb_kdb_tx_fire;
  import kdb_tx_pkg::*;

  parameter int SEED = 1;
  parameter int RANDOM_EVENTS = 24;

  localparam kdb_tx_cfg_t CFG = KDB_TX_CFG;
  localparam int ELEMENTS = CFG.elements;
  localparam int RUNS = CFG.runs;
  localparam int WAVEFORMS = CFG.waveforms;
  localparam int WATCHDOG = 400_000;
  localparam int NO_LIMIT = 65535;

  typedef kdb_tx_run_t wave_t[RUNS];

  // Keep the reference of one started event, built from the stimulus alone
  class fire_event;
    int            start;
    int            delay        [ELEMENTS];
    bit            driven       [ELEMENTS];
    int            first_over   [ELEMENTS];
    kdb_tx_level_e levels       [       $];
    int            drives_before[       $];
    int            on_time;
    int            length;
    int            span;
    bit            any;
  endclass

  typedef struct {
    int first;
    int last;
  } span_t;

  logic                                                  clk;
  logic                                                  clock_run;
  logic                                                  rst_n;
  logic                                                  clear_n;
  kdb_tx_delay_wr_t                                      delay_wr;
  kdb_tx_fire_ctrl_t                                     ctrl;
  kdb_tx_fire_status_t                                   status;
  kdb_tx_run_t         [CFG.waveforms-1:0][CFG.runs-1:0] wave;
  logic                [    ON_TIME_W-1:0]               on_time;
  logic                [     ELEMENTS-1:0]               tx_p;
  logic                [     ELEMENTS-1:0]               tx_n;
  logic                                                  tx_active;
  kdb_tx_evt_t                                           evt;

  int                                                    cycle = 0;
  int                                                    passed = 0;
  int                                                    failed = 0;
  int                                                    mismatches = 0;
  int                                                    driven_clocks = 0;
  int                                                    active_clocks = 0;
  int                                                    busy_pulses = 0;
  int                                                    on_time_pulses = 0;
  int                                                    last_clear_cycle = -10;
  bit                                                    checking = 1'b0;
  int                                                    delays                 [ELEMENTS];
  bit                                                    enables                [ELEMENTS];
  fire_event                                             events                 [       $];
  span_t                                                 clamps                 [       $];

  kdb_tx_fire #(
      .CFG     (CFG),
      .ctrl_t  (kdb_tx_fire_ctrl_t),
      .status_t(kdb_tx_fire_status_t),
      .wr_t    (kdb_tx_delay_wr_t),
      .evt_t   (kdb_tx_evt_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear_n   (clear_n),
      .delay_wr_i(delay_wr),
      .ctrl_i    (ctrl),
      .status_o  (status),
      .wave_i    (wave),
      .on_time_i (on_time),
      .tx_p      (tx_p),
      .tx_n      (tx_n),
      .tx_active (tx_active),
      .evt_o     (evt)
  );

  // Run a clock that the clear test can hold
  initial begin
    clk = 1'b0;
    clock_run = 1'b1;
    forever begin
      #1.25;
      if (clock_run) clk = ~clk;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Classify a level
  function automatic bit is_drive(kdb_tx_level_e level);
    return level == LEVEL_POS || level == LEVEL_NEG;
  endfunction

  // Find a clamp in any cycle from first to last, both included
  function automatic bit clamped_in(int first, int last);
    foreach (clamps[k]) begin
      if (clamps[k].first <= last && clamps[k].last >= first) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find the event whose outputs the ports show in a cycle
  function automatic int event_at(int port);
    for (int e = events.size() - 1; e >= 0; e--) begin
      if (events[e].start + FIRE_LATENCY <= port) return e;
    end
    return -1;
  endfunction

  // Expect tx_active, with the clamps up to a cycle
  function automatic bit expect_active(int port, int clamp_limit);
    int e;
    int offset;
    e = event_at(port);
    if (e < 0) return 1'b0;
    if (clamped_in(events[e].start, (port - 1 < clamp_limit) ? port - 1 : clamp_limit)) return 1'b0;
    offset = port - events[e].start - FIRE_LATENCY;
    return events[e].any && offset < events[e].span;
  endfunction

  // Expect the pulser code of one element
  function automatic logic [1:0] expect_code(int element, int port);
    int e;
    int t;
    kdb_tx_level_e level;
    e = event_at(port);
    if (e < 0) return 2'b00;
    if (clamped_in(events[e].start, port - 1)) return 2'b00;
    if (!events[e].driven[element]) return 2'b00;
    t = port - events[e].start - FIRE_LATENCY - events[e].delay[element];
    if (t < 0 || t >= events[e].length) return 2'b00;
    level = events[e].levels[t];
    if (is_drive(level) && events[e].drives_before[t] >= events[e].on_time) return 2'b00;
    return level == LEVEL_POS ? 2'b10 : level == LEVEL_NEG ? 2'b01 : 2'b00;
  endfunction

  // Expect the on-time flag in the cycle the ports show the first clamped clock
  function automatic bit expect_on_time(int now);
    int e;
    int port;
    e = event_at(now);
    if (e < 0) return 1'b0;
    for (int i = 0; i < ELEMENTS; i++) begin
      if (events[e].driven[i] && events[e].first_over[i] >= 0) begin
        port = events[e].start + FIRE_LATENCY + events[e].delay[i] + events[e].first_over[i];
        if (port == now && !clamped_in(events[e].start, port - 1)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Expect the backstop in the cycle after a start that meets a busy element
  function automatic bit expect_busy(int now);
    int last;
    for (int e = 1; e < events.size(); e++) begin
      if (events[e].start == now - 1) begin
        if (clamped_in(events[e-1].start, events[e].start - 1)) return 1'b0;
        for (int i = 0; i < ELEMENTS; i++) begin
          last = events[e-1].start + FIRE_LATENCY + events[e-1].delay[i] + events[e-1].length - 1;
          if (events[e-1].driven[i] && last >= events[e].start + FIRE_LATENCY) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Compare every port and status bit in every cycle
  always @(posedge clk) begin
    #0.4;
    if (!clear_n) last_clear_cycle = cycle;
    foreach (events[e]) begin
      if (events[e].start == cycle - 2) set_limit(events[e], int'(on_time));
    end
    if (checking) begin
      logic        [ELEMENTS-1:0] want_p;
      logic        [ELEMENTS-1:0] want_n;
      logic                       want_active;
      logic                       want_idle;
      logic                       want_busy;
      logic                       want_on_time;
      kdb_tx_evt_t                want_evt;
      for (int i = 0; i < ELEMENTS; i++) begin
        {want_p[i], want_n[i]} = clear_n ? expect_code(i, cycle) : 2'b00;
      end
      want_active = clear_n && expect_active(cycle, cycle);
      want_idle = !expect_active(cycle, cycle) && !expect_active(cycle + 1, cycle - 1);
      want_busy = expect_busy(cycle);
      want_on_time = expect_on_time(cycle);
      want_evt = '0;
      want_evt.flag[FLAG_ON_TIME] = want_on_time;
      if (tx_p !== want_p || tx_n !== want_n || tx_active !== want_active) begin
        mismatches++;
        if (mismatches <= 10)
          $display(
              "cycle %0d: tx_p %h tx_n %h tx_active %b, expected %h %h %b",
              cycle,
              tx_p,
              tx_n,
              tx_active,
              want_p,
              want_n,
              want_active
          );
      end
      // Skip idle for two cycles after the fault clear, which drops tx_active
      // while the channels still run
      if (cycle - last_clear_cycle > 2 && status.idle !== want_idle) begin
        mismatches++;
        if (mismatches <= 10)
          $display("cycle %0d: idle %b, expected %b", cycle, status.idle, want_idle);
      end
      if (status.busy_error !== want_busy || evt !== want_evt) begin
        mismatches++;
        if (mismatches <= 10)
          $display(
              "cycle %0d: busy_error %b on_time %b, expected %b %b",
              cycle,
              status.busy_error,
              evt.flag[FLAG_ON_TIME],
              want_busy,
              want_on_time
          );
      end
      driven_clocks += $countones(tx_p | tx_n);
      active_clocks += tx_active;
      busy_pulses += status.busy_error;
      on_time_pulses += evt.flag[FLAG_ON_TIME];
    end
  end

  // Step the stimulus
  task automatic next_cycle();
    @(posedge clk);
    #0.5;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  function automatic kdb_tx_run_t run(kdb_tx_level_e level, int clocks);
    kdb_tx_run_t value;
    value.level  = level;
    value.length = RUN_LEN_W'(clocks - 1);
    return value;
  endfunction

  function automatic kdb_tx_run_t random_run(int longest);
    kdb_tx_level_e level;
    level = kdb_tx_level_e'($urandom_range(2, 0));
    return run(level, $urandom_range(longest, 1));
  endfunction

  function automatic void load_wave(int index, wave_t runs);
    for (int j = 0; j < RUNS; j++) wave[index][j] = runs[j];
  endfunction

  function automatic wave_t filled_wave(kdb_tx_level_e level);
    wave_t runs;
    foreach (runs[j]) runs[j] = run(level, 1);
    return runs;
  endfunction

  // Write the shadow set in a random order, one element per cycle
  task automatic write_delays();
    int order[ELEMENTS];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[k]) begin
      delay_wr.valid  = 1'b1;
      delay_wr.index  = ELEM_W'(order[k]);
      delay_wr.enable = enables[order[k]];
      delay_wr.delay  = enables[order[k]] ? DELAY_W'(delays[order[k]]) : '0;
      next_cycle();
    end
    delay_wr = '0;
  endtask

  // Pulse the start, and keep the reference unless the clamp cancels it
  task automatic fire(int waveform);
    fire_event item;
    int drives;
    ctrl.start = 1'b1;
    ctrl.waveform = WAVE_SEL_W'(waveform);
    if (!ctrl.clamp) begin
      item = new();
      item.start = cycle;
      item.on_time = -1;
      for (int j = 0; j < RUNS; j++) begin
        if (wave[waveform][j].level == LEVEL_END) break;
        repeat (int'(wave[waveform][j].length) + 1) item.levels.push_back(wave[waveform][j].level);
      end
      item.length = item.levels.size();
      drives = 0;
      foreach (item.levels[t]) begin
        item.drives_before.push_back(drives);
        if (is_drive(item.levels[t])) drives++;
      end
      item.span = 0;
      item.any  = 1'b0;
      for (int i = 0; i < ELEMENTS; i++) begin
        item.delay[i] = delays[i];
        item.driven[i] = enables[i] && item.length > 0;
        item.first_over[i] = -1;
        if (item.driven[i]) begin
          item.any = 1'b1;
          if (delays[i] + item.length > item.span) item.span = delays[i] + item.length;
        end
      end
      events.push_back(item);
    end
    next_cycle();
    ctrl.start = 1'b0;
  endtask

  // Take the limit of the cycle after the start, when the channels load
  function automatic void set_limit(fire_event item, int limit);
    item.on_time = limit;
    foreach (item.levels[t]) begin
      if (is_drive(item.levels[t]) && item.drives_before[t] >= limit) begin
        for (int i = 0; i < ELEMENTS; i++) item.first_over[i] = t;
        break;
      end
    end
  endfunction

  function automatic void add_clamp(int first, int last);
    span_t span;
    span.first = first;
    span.last  = last;
    clamps.push_back(span);
  endfunction

  task automatic clamp_for(int count);
    add_clamp(cycle, cycle + count - 1);
    ctrl.clamp = 1'b1;
    wait_cycles(count);
    ctrl.clamp = 1'b0;
  endtask

  // Wait until the last event has left the ports
  task automatic drain();
    int port;
    port = events[$].start + FIRE_LATENCY + events[$].span + 4;
    while (cycle < port) next_cycle();
  endtask

  // Close a check group
  task automatic report(string name, int first_mismatches, int first_driven, bit needs_drive,
                        bit condition, string detail);
    int group_mismatches;
    int group_driven;
    group_mismatches = mismatches - first_mismatches;
    group_driven = driven_clocks - first_driven;
    if (group_mismatches == 0 && condition && (!needs_drive || group_driven > 0)) begin
      passed++;
      $display("pass %s: %0d element clocks driven%s", name, group_driven, detail);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches, %0d element clocks driven%s", name, group_mismatches,
               group_driven, detail);
    end
  endtask

  function automatic void random_delays(int largest, int enabled_percent);
    foreach (delays[i]) begin
      delays[i]  = $urandom_range(largest, 0);
      enables[i] = $urandom_range(99, 0) < enabled_percent;
    end
  endfunction

  // Run the check groups
  task automatic check_one_clock_runs();
    wave_t runs;
    int m0 = mismatches;
    int d0 = driven_clocks;
    foreach (runs[j]) runs[j] = run(j % 3 == 2 ? LEVEL_CLAMP : j % 2 ? LEVEL_NEG : LEVEL_POS, 1);
    runs[RUNS-1] = run(LEVEL_END, 1);
    load_wave(0, runs);
    foreach (delays[i]) begin
      delays[i]  = i % 5;
      enables[i] = i != 7;
    end
    write_delays();
    fire(0);
    drain();
    report("one-clock runs back to back", m0, d0, 1'b1, 1'b1, "");
  endtask

  task automatic check_longest_run();
    wave_t runs = filled_wave(LEVEL_END);
    int m0 = mismatches;
    int d0 = driven_clocks;
    runs[0] = run(LEVEL_POS, 1024);
    runs[1] = run(LEVEL_NEG, 1024);
    runs[2] = run(LEVEL_CLAMP, 1);
    runs[3] = run(LEVEL_POS, 1);
    runs[4] = run(LEVEL_NEG, 1024);
    load_wave(1, runs);
    random_delays(20, 90);
    write_delays();
    fire(1);
    drain();
    report("longest run of 1,024 clocks", m0, d0, 1'b1, 1'b1, "");
  endtask

  task automatic check_no_end_code();
    wave_t runs;
    int m0 = mismatches;
    int d0 = driven_clocks;
    foreach (runs[j]) runs[j] = random_run(6);
    runs[RUNS-1] = run(LEVEL_NEG, 3);
    load_wave(2, runs);
    random_delays(40, 80);
    write_delays();
    fire(2);
    drain();
    report("64 runs without an end code", m0, d0, 1'b1, events[$].length >= RUNS, "");
  endtask

  task automatic check_end_codes();
    int positions[4] = '{1, 2, 17, 63};
    foreach (positions[k]) begin
      wave_t runs;
      int m0 = mismatches;
      int d0 = driven_clocks;
      foreach (runs[j]) runs[j] = run(kdb_tx_level_e'(1 + j % 2), 1 + j % 4);
      runs[positions[k]] = run(LEVEL_END, 1);
      load_wave(3, runs);
      random_delays(30, 90);
      write_delays();
      fire(3);
      drain();
      report($sformatf("end code at run %0d", positions[k]), m0, d0, 1'b1, 1'b1, "");
    end
  endtask

  task automatic check_empty();
    wave_t runs = filled_wave(LEVEL_POS);
    int m0 = mismatches;
    int d0 = driven_clocks;
    int a0 = active_clocks;
    runs[0] = run(LEVEL_END, 1);
    load_wave(3, runs);
    random_delays(10, 100);
    write_delays();
    fire(3);
    wait_cycles(40);
    report("empty waveform", m0, d0, 1'b0, active_clocks == a0 && driven_clocks == d0, "");
  endtask

  task automatic check_disabled();
    wave_t runs = filled_wave(LEVEL_END);
    int m0 = mismatches;
    int d0 = driven_clocks;
    int a0 = active_clocks;
    runs[0] = run(LEVEL_POS, 2);
    runs[1] = run(LEVEL_NEG, 2);
    load_wave(0, runs);
    random_delays(10, 0);
    enables[0]  = 1'b1;
    enables[63] = 1'b1;
    delays[63]  = 11;
    write_delays();
    fire(0);
    drain();
    report("disabled elements", m0, d0, 1'b1, driven_clocks - d0 == 8, "");

    m0 = mismatches;
    d0 = driven_clocks;
    a0 = active_clocks;
    random_delays(10, 0);
    write_delays();
    fire(0);
    wait_cycles(40);
    report("every element disabled", m0, d0, 1'b0, active_clocks == a0, "");
  endtask

  task automatic check_delay_limits();
    wave_t runs = filled_wave(LEVEL_END);
    int m0 = mismatches;
    int d0 = driven_clocks;
    runs[0] = run(LEVEL_POS, 2);
    runs[1] = run(LEVEL_CLAMP, 1);
    runs[2] = run(LEVEL_NEG, 2);
    load_wave(1, runs);
    random_delays(DELAY_MAX, 50);
    delays[0]   = 0;
    enables[0]  = 1'b1;
    delays[1]   = DELAY_MAX;
    enables[1]  = 1'b1;
    delays[62]  = DELAY_MAX - 1;
    enables[62] = 1'b1;
    delays[63]  = 1;
    enables[63] = 1'b1;
    write_delays();
    fire(1);
    drain();
    report("delays 0 and 65,535", m0, d0, 1'b1, events[$].span == DELAY_MAX + 5, "");
  endtask

  task automatic check_on_time();
    wave_t runs = filled_wave(LEVEL_END);
    int limits[3] = '{7, 6, 0};
    string names[3] = '{
        "on-time limit just met",
        "on-time limit just exceeded",
        "on-time limit of zero"
    };
    runs[0] = run(LEVEL_POS, 3);
    runs[1] = run(LEVEL_CLAMP, 2);
    runs[2] = run(LEVEL_NEG, 4);
    runs[3] = run(LEVEL_CLAMP, 2);
    load_wave(2, runs);
    foreach (limits[k]) begin
      int m0 = mismatches;
      int d0 = driven_clocks;
      int p0 = on_time_pulses;
      random_delays(12, 90);
      on_time = ON_TIME_W'(limits[k]);
      write_delays();
      fire(2);
      drain();
      report(names[k], m0, d0, limits[k] != 0, (on_time_pulses - p0 > 0) == (limits[k] < 7),
             $sformatf(", %0d flag pulses", on_time_pulses - p0));
    end

    // Clamp in the cycle before the clock that passes the limit
    begin
      int m0 = mismatches;
      int d0 = driven_clocks;
      int p0 = on_time_pulses;
      int c0;
      foreach (delays[i]) begin
        delays[i]  = 0;
        enables[i] = 1'b1;
      end
      on_time = ON_TIME_W'(3);
      write_delays();
      c0 = cycle;
      fire(2);
      while (cycle < c0 + FIRE_LATENCY + 5 - 1) next_cycle();
      clamp_for(1);
      drain();
      report("clamp before the on-time limit", m0, d0, 1'b1, on_time_pulses == p0, "");
    end
    on_time = ON_TIME_W'(NO_LIMIT);
  endtask

  task automatic check_clamp();
    wave_t runs = filled_wave(LEVEL_END);
    int m0 = mismatches;
    int d0 = driven_clocks;
    int a0;
    runs[0] = run(LEVEL_POS, 40);
    runs[1] = run(LEVEL_NEG, 40);
    load_wave(0, runs);
    random_delays(20, 90);
    write_delays();
    fire(0);
    wait_cycles(30);
    clamp_for(3);
    wait_cycles(100);
    report("clamp in mid-waveform", m0, d0, 1'b1, status.idle, "");

    m0 = mismatches;
    d0 = driven_clocks;
    a0 = active_clocks;
    ctrl.clamp = 1'b1;
    add_clamp(cycle, cycle);
    fire(0);
    ctrl.clamp = 1'b0;
    wait_cycles(120);
    report("clamp beats a start in the same cycle", m0, d0, 1'b0,
           active_clocks == a0 && status.idle, "");
  endtask

  task automatic check_clear();
    wave_t runs = filled_wave(LEVEL_END);
    int m0 = mismatches;
    int d0 = driven_clocks;
    int edges;
    bit was_driving;
    bit was_cleared;
    bit held;
    bit follows;
    runs[0] = run(LEVEL_POS, 200);
    load_wave(1, runs);
    random_delays(5, 100);
    write_delays();

    // Clear between two edges of a running clock
    fire(1);
    wait_cycles(20);
    was_driving = tx_active && tx_p != '0;
    #0.4;
    clear_n = 1'b0;
    #0.2;
    was_cleared = tx_p == '0 && tx_n == '0 && !tx_active;
    wait_cycles(2);
    add_clamp(cycle, cycle + 2);
    ctrl.clamp = 1'b1;
    wait_cycles(2);
    clear_n = 1'b1;
    next_cycle();
    ctrl.clamp = 1'b0;
    wait_cycles(20);
    report("fault clear between clock edges", m0, d0, 1'b1,
           was_driving && was_cleared && status.idle, "");

    // Clear with the clock held
    m0 = mismatches;
    d0 = driven_clocks;
    fire(1);
    wait_cycles(20);
    clock_run = 1'b0;
    #10;
    edges = cycle;
    was_driving = tx_active && tx_p != '0;
    clear_n = 1'b0;
    #0.01;
    was_cleared = tx_p == '0 && tx_n == '0 && !tx_active;
    #10;
    was_cleared = was_cleared && tx_p == '0 && tx_n == '0 && !tx_active && cycle == edges;
    ctrl.clamp  = 1'b1;
    add_clamp(cycle, cycle + 3);
    clock_run = 1'b1;
    wait_cycles(3);
    clear_n = 1'b1;
    next_cycle();
    ctrl.clamp = 1'b0;
    wait_cycles(20);
    report("fault clear with the clock held", m0, d0, 1'b1,
           was_driving && was_cleared && status.idle, "");

    // Clear for two edges with no clamp, as a short rst_n pulse gives it
    // The channels keep playing. The ports are still low just before the
    // first edge that sees clear_n high, load at that edge and follow the
    // channels from then on.
    m0 = mismatches;
    d0 = driven_clocks;
    fire(1);
    wait_cycles(20);
    was_driving = tx_active && tx_p != '0;
    #0.4;
    clear_n = 1'b0;
    #0.2;
    was_cleared = tx_p == '0 && tx_n == '0 && !tx_active;
    wait_cycles(2);
    clear_n = 1'b1;
    #1.9;
    held = tx_p == '0 && tx_n == '0 && !tx_active;
    next_cycle();
    follows = tx_active && tx_p != '0;
    drain();
    report("fault clear of two edges while playing", m0, d0, 1'b1,
           was_driving && was_cleared && held && follows && status.idle, "");
  endtask

  task automatic check_backstop();
    wave_t runs = filled_wave(LEVEL_END);
    int m0;
    int d0;
    int b0;
    int c0;
    runs[0] = run(LEVEL_POS, 4);
    runs[1] = run(LEVEL_NEG, 4);
    load_wave(2, runs);

    // Start again while an element still counts
    m0 = mismatches;
    d0 = driven_clocks;
    b0 = busy_pulses;
    random_delays(30, 90);
    delays[9]  = 300;
    enables[9] = 1'b1;
    write_delays();
    fire(2);
    wait_cycles(150);
    fire(2);
    wait_cycles(2);
    clamp_for(2);
    wait_cycles(20);
    report("backstop while counting", m0, d0, 1'b1, busy_pulses - b0 == 1, "");

    // Start again while an element still plays
    m0 = mismatches;
    d0 = driven_clocks;
    b0 = busy_pulses;
    foreach (delays[i]) begin
      delays[i]  = 0;
      enables[i] = 1'b1;
    end
    delays[20] = 10;
    write_delays();
    c0 = cycle;
    fire(2);
    while (cycle < c0 + 10 + 8 - 1) next_cycle();
    fire(2);
    wait_cycles(2);
    clamp_for(2);
    wait_cycles(20);
    report("backstop while playing", m0, d0, 1'b1, busy_pulses - b0 == 1, "");

    // Start again on the last clock, which is no error and keeps tx_active high
    m0 = mismatches;
    d0 = driven_clocks;
    b0 = busy_pulses;
    c0 = cycle;
    fire(2);
    while (cycle < c0 + 10 + 8) next_cycle();
    fire(2);
    drain();
    report("next start on the last clock", m0, d0, 1'b1, busy_pulses == b0, $sformatf(
           ", span %0d", events[$].span));
  endtask

  task automatic check_random();
    int m0 = mismatches;
    int d0 = driven_clocks;
    int b0 = busy_pulses;
    for (int k = 0; k < RANDOM_EVENTS; k++) begin
      int waveform;
      int gap;
      waveform = $urandom_range(WAVEFORMS - 1, 0);
      if (!events[$].any || cycle > events[$].start + FIRE_LATENCY + events[$].span) begin
        wave_t runs;
        foreach (runs[j]) runs[j] = random_run($urandom_range(1, 0) ? 3 : 40);
        if ($urandom_range(3, 0) != 0) runs[$urandom_range(RUNS-1, 1)] = run(LEVEL_END, 1);
        load_wave(waveform, runs);
      end
      on_time = ON_TIME_W'($urandom_range(3, 0) == 0 ? $urandom_range(60, 0) : NO_LIMIT);
      random_delays($urandom_range(1, 0) ? 8 : 200, $urandom_range(100, 20));
      write_delays();
      gap = events[$].start + events[$].span + ($urandom_range(1, 0) ? 0 : $urandom_range(30, 1));
      while (cycle < gap) next_cycle();
      fire(waveform);
    end
    drain();
    on_time = ON_TIME_W'(NO_LIMIT);
    report($sformatf("%0d random events", RANDOM_EVENTS), m0, d0, 1'b1, busy_pulses == b0, "");
  endtask

  // Reset, then run every group
  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    clear_n = 1'b0;
    delay_wr = '0;
    ctrl = '0;
    on_time = ON_TIME_W'(NO_LIMIT);
    for (int w = 0; w < WAVEFORMS; w++) load_wave(w, filled_wave(LEVEL_END));
    repeat (4) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    wait_cycles(2);
    clear_n = 1'b1;
    wait_cycles(2);
    checking = 1'b1;
    $display("tb_kdb_tx_fire: %0d elements, %0d runs, seed %0d", ELEMENTS, RUNS, SEED);

    check_one_clock_runs();
    check_longest_run();
    check_no_end_code();
    check_end_codes();
    check_empty();
    check_disabled();
    check_on_time();
    check_clamp();
    check_clear();
    check_backstop();
    check_random();
    check_delay_limits();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_kdb_tx_fire failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("watchdog: run did not finish in %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_kdb_tx_fire watchdog");
  end

endmodule
