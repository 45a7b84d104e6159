// Baseband unit testbench

module tb_baseband;
  import kdb_pkg::*;

  localparam kdb_cfg_t CFG = KDB_CFG_PRODUCT;
  localparam int MAX_EXP = 40000;
  localparam int MAX_LINES = 64;
  localparam int MAX_TICKS = 40000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int MAX_OWED = 64;

  // Check modes
  localparam int CHECK_EXACT = 0;
  localparam int CHECK_OVERFLOW = 1;
  localparam int CHECK_DISABLED = 2;
  localparam int CHECK_RESET = 3;

  // Ready set by the stimulus
  localparam int READY_STIM = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;

  always #1.25 clk = !clk;

  // Design under test
  kdb_line_t    [CFG.line_entries-1:0] line_tab;
  kdb_tab_req_t                        tab_req;
  kdb_tab_rsp_t                        tab_rsp;
  kdb_wsum_t                           wsum;
  logic                                tvalid;
  logic                                tready;
  logic         [          2*IQ_W-1:0] tdata;
  logic         [          BEAM_W-1:0] tid;
  logic         [                 1:0] tuser;
  logic                                tlast;
  kdb_evt_t                            evt;

  kdb_baseband #(
      .CFG  (CFG),
      .req_t(kdb_wsum_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (enable),
      .line_tab_i   (line_tab),
      .tab_req_i    (tab_req),
      .tab_rsp_o    (tab_rsp),
      .wsum_i       (wsum),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tid   (tid),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast),
      .evt_o        (evt)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("  error: %s", what);
    end
  endtask

  // Print every failed count of a scenario, past the limit of check
  task automatic check_count(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("  error: %s", what);
    end
  endtask

  // Expected beats
  int exp_count;
  int exp_line[MAX_EXP];
  int exp_beam[MAX_EXP];
  int exp_i[MAX_EXP];
  int exp_q[MAX_EXP];
  int exp_user[MAX_EXP];
  int exp_last[MAX_EXP];
  int exp_tick[MAX_EXP];
  int exp_regular[MAX_EXP];
  int exp_lines_out;
  int exp_lines_marked;
  int exp_lines_dropped;
  int exp_beats;
  int exp_saturations;
  int exp_overflows;
  int exp_released_owed;
  int line_first[MAX_LINES][MAX_BEAMS];
  int line_beats[MAX_LINES][MAX_BEAMS];
  int lines_total;

  // Scenario settings
  int ready_mode;
  int ready_low_pct;
  int hold_from;
  int hold_to;
  int check_mode;
  int tvalid_seen;
  bit stim_done;
  bit stim_ready;
  longint tick_cycle[MAX_TICKS];
  longint scenario_start;

  // Observed
  int got_count;
  int got_out;
  int got_marked;
  int got_dropped;
  int got_fifo_full;
  int got_line_drop;
  int got_saturate;
  longint last_beat_cycle;
  int latency_min;
  int latency_max;
  int latency_samples;

  // Owed terminations after a release, and the beats held
  bit released;
  longint release_pop[MAX_OWED];
  int release_pops;
  int release_owed;
  int release_paired;
  int owed_delay_max;
  int held;
  int held_max;

  // Segment tracking for the overflow check
  int seg_line[MAX_BEAMS];
  int seg_pos[MAX_BEAMS];
  bit seg_open[MAX_BEAMS];
  int seg_cursor[MAX_BEAMS];
  int seg_count[MAX_BEAMS];
  int seg_truncated;
  int seg_full;
  logic [MAX_BEAMS-1:0] seg_seen[MAX_LINES];

  task automatic load_expected(input string folder);
    int fd;
    string kind;
    int code;
    int line;
    int beam;
    int value_i;
    int value_q;
    int user;
    int last;
    int tick;
    int regular;
    exp_count   = 0;
    lines_total = 0;
    for (int l = 0; l < MAX_LINES; l++) begin
      for (int b = 0; b < MAX_BEAMS; b++) begin
        line_first[l][b] = -1;
        line_beats[l][b] = 0;
      end
    end
    fd = $fopen({folder, "/exp.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/exp.txt", folder);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "B") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d", line, beam, value_i, value_q, user, last,
                       tick, regular);
        if (code != 8) $fatal(1, "bad beat line in %s", folder);
        exp_line[exp_count] = line;
        exp_beam[exp_count] = beam;
        exp_i[exp_count] = value_i;
        exp_q[exp_count] = value_q;
        exp_user[exp_count] = user;
        exp_last[exp_count] = last;
        exp_tick[exp_count] = tick;
        exp_regular[exp_count] = regular;
        if (line_first[line][beam] < 0) line_first[line][beam] = exp_count;
        line_beats[line][beam]++;
        if (line + 1 > lines_total) lines_total = line + 1;
        exp_count++;
      end else if (kind == "S") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            exp_lines_out,
            exp_lines_marked,
            exp_lines_dropped,
            exp_beats,
            exp_saturations,
            exp_overflows,
            exp_released_owed
        );
        if (code != 7) $fatal(1, "bad summary line in %s", folder);
      end else begin
        $fatal(1, "unknown record %s in %s/exp.txt", kind, folder);
      end
    end
    $fclose(fd);
  endtask

  task automatic load_cfg(input string folder);
    int fd;
    int code;
    fd = $fopen({folder, "/cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/cfg.txt", folder);
    code = $fscanf(fd, "%d %d %d %d %d", ready_mode, ready_low_pct, hold_from, hold_to, check_mode);
    if (code != 5) $fatal(1, "bad cfg in %s", folder);
    $fclose(fd);
  endtask

  // Stimulus
  task automatic run_stimulus(input string folder);
    int fd;
    int code;
    string kind;
    int bank;
    int tap;
    int value;
    int entry;
    int beams;
    int gain;
    int decim;
    int cic_shift;
    int fir_bank;
    longint unsigned inc;
    longint unsigned phase[MAX_BEAMS];
    int gap;
    int valid;
    int first;
    int last;
    int drop;
    int mark;
    int n;
    longint main_sum[MAX_BEAMS];
    int tick;
    tick = 0;
    fd   = $fopen({folder, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.txt", folder);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "stimulus ended without E in %s", folder);
      if (kind == "E") break;
      if (kind == "C") begin
        code = $fscanf(fd, "%d %d %d", bank, tap, value);
        @(posedge clk);
        tab_req <= '{
            valid: 1'b1,
            write: 1'b1,
            table_sel: TAB_FIR,
            index: 10'(32 * bank + tap),
            wdata: 32'(value)
        };
        @(posedge clk);
        tab_req <= '0;
      end else if (kind == "R") begin
        code = $fscanf(fd, "%d %d %d", bank, tap, value);
        @(posedge clk);
        tab_req <= '{
            valid: 1'b1,
            write: 1'b0,
            table_sel: TAB_FIR,
            index: 10'(32 * bank + tap),
            wdata: '0
        };
        @(posedge clk);
        tab_req <= '0;
        @(posedge clk);
        check(tab_rsp.rdata == 32'(value), $sformatf(
              "FIR table bank %0d tap %0d read %0h, expected %0h", bank, tap, tab_rsp.rdata, value
              ));
      end else if (kind == "L") begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d",
            entry,
            beams,
            gain,
            decim,
            cic_shift,
            fir_bank,
            inc,
            phase[0],
            phase[1],
            phase[2],
            phase[3]
        );
        if (code != 11) $fatal(1, "bad line record in %s", folder);
        line_tab[entry] <= '{
            line_id: 8'(entry),
            beams: 3'(beams),
            win_bank: 1'b0,
            fir_bank: 1'(fir_bank),
            coh_en: 1'b0,
            coh_window: '0,
            coh_eps: '0,
            decim: 5'(decim),
            gain_shift: 4'(gain),
            cic_shift: 5'(cic_shift),
            nco_inc: 32'(inc),
            nco_phase: {32'(phase[3]), 32'(phase[2]), 32'(phase[1]), 32'(phase[0])},
            t_start: '0
        };
      end else if (kind == "Y") begin
        code = $fscanf(fd, "%d", value);
        if (code != 1) $fatal(1, "bad ready record in %s", folder);
        @(posedge clk);
        stim_ready <= 1'(value);
        released = value != 0;
        release_pops = 0;
        release_paired = 0;
      end else if (kind == "X") begin
        // Scramble the entry right after its line's first tick, to show the parameters
        // were latched. It takes no cycle, so the ticks keep the period of the slice.
        code = $fscanf(fd, "%d", entry);
        line_tab[entry] <= {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
      end else if (kind == "T") begin
        if (check_mode == CHECK_RESET && cycle - scenario_start >= hold_from) break;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d",
            gap,
            valid,
            first,
            last,
            drop,
            mark,
            entry,
            n,
            main_sum[0],
            main_sum[1],
            main_sum[2],
            main_sum[3]
        );
        if (code != 12) $fatal(1, "bad tick record in %s", folder);
        repeat (gap - 1) @(posedge clk);
        wsum.valid <= 1'b1;
        wsum.tag <= '{
            valid: 1'(valid),
            first: 1'(first),
            last: 1'(last),
            drop: 1'(drop),
            mark: 1'(mark),
            entry: 3'(entry),
            line_id: 8'(entry),
            n: 14'(n)
        };
        wsum.main <= {32'(main_sum[3]), 32'(main_sum[2]), 32'(main_sum[1]), 32'(main_sum[0])};
        tick_cycle[tick] = cycle + 1;
        tick++;
        @(posedge clk);
        wsum <= '0;
      end else begin
        $fatal(1, "unknown record %s in %s/stim.txt", kind, folder);
      end
    end
    $fclose(fd);
  endtask

  // Stream ready pattern
  always @(posedge clk) begin
    case (ready_mode)
      1: tready <= ($urandom % 100) >= ready_low_pct;
      2: tready <= !(cycle - scenario_start >= hold_from && cycle - scenario_start < hold_to);
      READY_STIM: tready <= stim_ready;
      default: tready <= 1'b1;
    endcase
  end

  // Events
  always @(posedge clk) begin
    if (rst_n) begin
      got_out += evt.line_out;
      got_marked += evt.line_marked;
      got_dropped += evt.line_dropped;
      got_fifo_full += evt.flag[FLAG_FIFO_FULL];
      got_line_drop += evt.flag[FLAG_LINE_DROP];
      got_saturate += evt.flag[FLAG_SATURATE];
    end
  end

  // Pair the k-th owed termination written after a release with the k-th beat
  // that left the port, which made its room
  always @(posedge clk) begin
    if (rst_n) begin
      held = held + int'(u_dut.u_out_fifo.wr_en) - int'(tvalid && tready);
      if (held > held_max) held_max = held;
      if (released && tvalid && tready && release_pops < MAX_OWED) begin
        release_pop[release_pops] = cycle;
        release_pops++;
      end
      if (released && u_dut.u_out_fifo.owed_write) begin
        check(release_paired < release_pops, "owed termination written before a beat left the port");
        if (release_paired < release_pops) begin
          if (int'(cycle - release_pop[release_paired]) > owed_delay_max) begin
            owed_delay_max = int'(cycle - release_pop[release_paired]);
          end
        end
        release_paired++;
        release_owed++;
      end
    end
  end

  // Stream monitor
  always @(posedge clk) begin
    if (tvalid) tvalid_seen++;
    if (rst_n && tvalid && tready) begin
      last_beat_cycle = cycle;
      if (check_mode == 0) check_exact();
      else check_segment();
      got_count++;
    end
  end

  task automatic check_exact();
    int k;
    int latency;
    k = got_count;
    if (k >= exp_count) begin
      check(0, $sformatf("extra beat beam %0d data %08h", tid, tdata));
      return;
    end
    check(
        tid == BEAM_W'(exp_beam[k]) && tdata == {16'(exp_q[k]), 16'(exp_i[k])}
          && tuser == 2'(exp_user[k]) && tlast == 1'(exp_last[k]),
        $sformatf(
        "beat %0d (line %0d) got beam %0d data %08h user %0d last %0d, expected beam %0d data %04h%04h user %0d last %0d",
        k,
        exp_line[k],
        tid,
        tdata,
        tuser,
        tlast,
        exp_beam[k],
        16'(exp_q[k]),
        16'(exp_i[k]),
        exp_user[k],
        exp_last[k]
        ));
    if (ready_mode == 0 && exp_regular[k] != 0 && exp_beam[k] == 0) begin
      latency = int'(cycle - tick_cycle[exp_tick[k]]);
      if (latency_samples == 0 || latency < latency_min) latency_min = latency;
      if (latency_samples == 0 || latency > latency_max) latency_max = latency;
      latency_samples++;
    end
  endtask

  function automatic bit beat_matches(input int k);
    return tdata == {16'(exp_q[k]), 16'(exp_i[k])} && tuser == 2'(exp_user[k])
        && tlast == 1'(exp_last[k]);
  endfunction

  // Beats of one beam are interleaved with the line's other beams
  function automatic int line_stride(input int line);
    int stride;
    stride = 0;
    for (int b = 0; b < MAX_BEAMS; b++) begin
      if (line_first[line][b] >= 0) stride++;
    end
    return stride;
  endfunction

  function automatic bit is_termination(input int user_first);
    return tdata == '0 && tlast && tuser[1] && tuser[0] == 1'(user_first);
  endfunction

  task automatic check_segment();
    int b;
    int line;
    int pos;
    int k;
    b = int'(tid);
    if (tuser[0]) begin
      check(!seg_open[b], $sformatf("beam %0d started a line inside an open one", b));
      line = -1;
      // Take the first later line whose first beat matches; a bare termination takes the next one
      for (int l = seg_cursor[b]; l < lines_total && line < 0; l++) begin
        k = line_first[l][b];
        if (k >= 0 && (is_termination(1) || beat_matches(k))) begin
          line = l;
        end
      end
      check(line >= 0, $sformatf("beam %0d line start %08h matches no expected line", b, tdata));
      if (line < 0) return;
      seg_line[b] = line;
      seg_pos[b] = 0;
      seg_open[b] = 1'b1;
      seg_cursor[b] = line + 1;
      seg_count[b]++;
      seg_seen[line][b] = 1'b1;
    end else begin
      check(seg_open[b], $sformatf("beam %0d beat outside a line", b));
      if (!seg_open[b]) return;
    end
    line = seg_line[b];
    pos = seg_pos[b];
    k = line_first[line][b] + pos * line_stride(line);
    if (pos < line_beats[line][b] && tdata == {16'(exp_q[k]), 16'(exp_i[k])}
        && tuser == 2'(exp_user[k]) && tlast == 1'(exp_last[k])) begin
      if (tlast) seg_full++;
    end else begin
      check(is_termination(pos == 0), $sformatf(
            "beam %0d line %0d beat %0d neither expected nor a termination", b, line, pos));
      if (is_termination(pos == 0)) seg_truncated++;
    end
    seg_pos[b]++;
    if (tlast) seg_open[b] = 1'b0;
  endtask

  task automatic reset_scenario();
    for (int l = 0; l < MAX_LINES; l++) begin
      seg_seen[l] = '0;
    end
    got_count = 0;
    tvalid_seen = 0;
    got_out = 0;
    got_marked = 0;
    got_dropped = 0;
    got_fifo_full = 0;
    got_line_drop = 0;
    got_saturate = 0;
    latency_samples = 0;
    stim_ready = 1'b1;
    released = 1'b0;
    release_pops = 0;
    release_owed = 0;
    release_paired = 0;
    owed_delay_max = 0;
    held = 0;
    held_max = 0;
    latency_min = 0;
    latency_max = 0;
    seg_truncated = 0;
    seg_full = 0;
    for (int b = 0; b < MAX_BEAMS; b++) begin
      seg_open[b]   = 1'b0;
      seg_cursor[b] = 0;
      seg_count[b]  = 0;
    end
  endtask

  task automatic finish_scenario(input string name, input int errors_before);
    $display("scenario %s: %0d beats, %0d saturation events", name, got_count, got_saturate);
    if (errors == errors_before) begin
      passed++;
      $display("scenario %s: PASS", name);
    end else begin
      failed++;
      $display("scenario %s: FAIL (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Reset with beats in flight, then a table read in the first cycle after it
  task automatic reset_in_traffic(input string name);
    int count_at_reset;
    $display("scenario %s: reset at cycle %0d with %0d beats delivered", name,
             cycle - scenario_start, got_count);
    check(got_count > 0, "no traffic before the reset");
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!tvalid, "tvalid high during reset");
    end
    rst_n   <= 1'b1;
    tab_req <= '{valid: 1'b1, write: 1'b0, table_sel: TAB_FIR, index: 10'd15, wdata: '0};
    @(posedge clk);
    check(!tvalid, "tvalid high in the first cycle after reset");
    tab_req <= '0;
    @(posedge clk);
    check(tab_rsp.rdata == 32'd16384, $sformatf(
          "FIR bank 0 tap 15 reads %0h after reset", tab_rsp.rdata));
    count_at_reset = got_count;
    repeat (200) @(posedge clk);
    check(got_count == count_at_reset, "beats appeared after reset without input");
  endtask

  task automatic run_scenario(input string root, input string name);
    string folder;
    longint drain_start;
    int errors_before;
    folder = {root, "/", name};
    $display("scenario %s: loading", name);
    load_cfg(folder);
    load_expected(folder);
    rst_n <= 1'b0;
    wsum <= '0;
    tab_req <= '0;
    repeat (4) @(posedge clk);
    reset_scenario();
    errors_before = errors;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    scenario_start = cycle;
    $display("scenario %s: running, %0d expected beats", name, exp_count);
    enable <= check_mode != CHECK_DISABLED;
    run_stimulus(folder);
    if (check_mode == CHECK_RESET) begin
      reset_in_traffic(name);
      finish_scenario(name, errors_before);
      return;
    end
    // Drain: stop once every expected beat arrived, or when the stream stays quiet
    last_beat_cycle = cycle;
    drain_start = cycle;
    while ((check_mode != 0 || got_count < exp_count) && cycle - last_beat_cycle < DRAIN_CYCLES
           && !(check_mode != 0 && cycle - last_beat_cycle > 2000 && cycle - scenario_start > hold_to)) begin
      @(posedge clk);
      // Cycle watchdog: a stream that never goes quiet ends the scenario
      if (cycle - drain_start > 4 * exp_count + DRAIN_CYCLES) begin
        check(0, $sformatf(
              "watchdog: stream still busy %0d cycles after the stimulus", cycle - drain_start));
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (check_mode == CHECK_DISABLED) begin
      check(tvalid_seen == 0, $sformatf(
            "tvalid high in %0d cycles with the output disabled", tvalid_seen));
      check(
          got_out == 0 && got_marked == 0 && got_dropped == 0 && got_fifo_full == 0
            && got_saturate == 0,
          "events from a disabled back end");
    end else if (check_mode == CHECK_EXACT) begin
      // Stages may saturate in one cycle and share an event, so only presence is compared
      check((got_saturate > 0) == (exp_saturations > 0), $sformatf(
            "%0d saturation events, the model clipped %0d values", got_saturate, exp_saturations));
      check_count(got_count == exp_count, $sformatf(
            "%0d beats received, %0d expected", got_count, exp_count));
      check_count(got_out == exp_lines_out, $sformatf("line_out %0d, expected %0d", got_out, exp_lines_out
            ));
      check_count(got_marked == exp_lines_marked, $sformatf(
            "line_marked %0d, expected %0d", got_marked, exp_lines_marked));
      check_count(got_dropped == exp_lines_dropped, $sformatf(
            "line_dropped %0d, expected %0d", got_dropped, exp_lines_dropped));
      check_count((got_line_drop > 0) == (exp_lines_dropped > 0), $sformatf(
            "line_drop set %0d times, expected %0s", got_line_drop,
            exp_lines_dropped > 0 ? "set" : "clear"));
      check_count((got_fifo_full > 0) == (exp_overflows > 0), $sformatf(
            "fifo_full set %0d times, expected %0s", got_fifo_full,
            exp_overflows > 0 ? "set" : "clear"));
      if (ready_mode == READY_STIM) begin
        check_count(release_owed == exp_released_owed, $sformatf(
              "%0d owed terminations written after the releases, expected %0d", release_owed,
              exp_released_owed));
        $display("scenario %s: %0d lines dropped whole, %0d owed terminations after the releases",
                 name, got_dropped, release_owed);
        $display("scenario %s: held at most %0d beats, owed termination written at most %0d cycles after the beat that made room left the port",
                 name, held_max, owed_delay_max);
      end
      if (ready_mode == 0) begin
        check(latency_samples > 0 && latency_min == latency_max, $sformatf(
              "latency not fixed: %0d to %0d cycles", latency_min, latency_max));
        $display("scenario %s: latency from the period tick to beam 0 is %0d cycles (%0d beats)",
                 name, latency_min, latency_samples);
      end
    end else begin
      // A delivered line has one line on every active beam, a dropped one on none
      for (int l = 0; l < lines_total; l++) begin
        for (int b = 0; b < MAX_BEAMS; b++) begin
          if (line_first[l][b] >= 0) begin
            check(
                seg_seen[l][b] == seg_seen[l][0], $sformatf(
                "line %0d delivered on beam 0 (%0d) but not alike on beam %0d", l, seg_seen[l][0], b
                ));
          end else begin
            check(!seg_seen[l][b], $sformatf("line %0d delivered on inactive beam %0d", l, b));
          end
        end
      end
      for (int b = 0; b < MAX_BEAMS; b++) begin
        check(!seg_open[b], $sformatf("beam %0d line left open", b));
      end
      check(seg_count[0] + got_dropped == lines_total, $sformatf(
            "%0d lines delivered and %0d dropped, %0d sent", seg_count[0], got_dropped, lines_total
            ));
      check(got_out == seg_count[0], $sformatf("line_out %0d, delivered %0d", got_out, seg_count[0]
            ));
      check(got_dropped > 0 && got_line_drop == got_dropped, "no line was dropped whole");
      check(got_fifo_full > 0 && seg_truncated > 0, "no line overflowed");
      check(seg_cursor[0] == lines_total, "last line was not delivered");
      $display(
          "scenario %s: %0d lines delivered (%0d beam ends truncated), %0d dropped whole, %0d overflows",
          name, seg_count[0], seg_truncated, got_dropped, got_fifo_full);
    end
    finish_scenario(name, errors_before);
  endtask

  initial begin
    string root;
    string name;
    int fd;
    int code;
    tready = 1'b1;
    ready_mode = 0;
    wsum = '0;
    tab_req = '0;
    line_tab = '0;
    if (!$value$plusargs("vec=%s", root)) root = "build/baseband/vec";
    fd = $fopen({root, "/index.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/index.txt", root);
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      run_scenario(root, name);
    end
    $fclose(fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "baseband unit test failed");
    $finish;
  end

endmodule
