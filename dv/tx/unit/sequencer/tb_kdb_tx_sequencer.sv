// Transmit sequencer unit testbench

module tb_kdb_tx_sequencer;
  import kdb_tx_pkg::*;

  parameter int SEED = 1;

  localparam int INSTANCES = 3;
  localparam int MASTER = 0;
  localparam int SLAVE = 1;
  localparam int SLAVE2 = 2;
  localparam int WAVES = KDB_TX_CFG.waveforms;
  localparam longint WATCHDOG = 400000;

  // The delays of an event are ready and checked from the cycle after the
  // calculator's done, and ready_out follows one cycle later
  localparam int READY_AFTER_DONE = 1;

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [EVENT_W-1:0] index_t;

  typedef struct {
    longint       cycle;
    kdb_tx_sync_t word;
  } word_rec_t;

  typedef struct {
    longint cycle;
    page_t  page;
    index_t index;
  } fetch_rec_t;

  typedef struct {
    longint cycle;
    index_t index;
  } trigger_rec_t;

  typedef struct {
    longint cycle;
    int     cause;
    page_t  page;
    index_t index;
  } halt_rec_t;

  typedef struct {
    longint t;
    int     page;
    int     index;
    bit     frame;
    int     next_page;
    int     next_index;
  } ref_event_t;

  logic                                             clk;
  logic                                             rst_n;
  logic                                             reset_one              [INSTANCES];
  logic                                             rst_dut_n              [INSTANCES];
  longint                                           cycle = 0;
  int                                               passed = 0;
  int                                               failed = 0;
  int                                               group_errors = 0;

  // Ports of the instances
  kdb_tx_ctrl_t                                     ctrl                   [INSTANCES];
  kdb_tx_seq_status_t                               status                 [INSTANCES];
  kdb_tx_evt_t                                      evt                    [INSTANCES];
  kdb_tx_fetch_req_t                                fetch_req              [INSTANCES];
  kdb_tx_fetch_rsp_t                                fetch_rsp              [INSTANCES];
  kdb_tx_calc_req_t                                 calc_req               [INSTANCES];
  kdb_tx_calc_rsp_t                                 calc_rsp               [INSTANCES];
  logic                [ WAVES-1:0][WAVE_LEN_W-1:0] wave_len               [INSTANCES];
  kdb_tx_fire_ctrl_t                                fire_ctrl              [INSTANCES];
  kdb_tx_fire_status_t                              fire_status            [INSTANCES];
  logic                [SYNC_W-1:0]                 sync_out               [INSTANCES];
  logic                [SYNC_W-1:0]                 sync_in                [INSTANCES];
  logic                                             ready_out              [INSTANCES];
  logic                                             ready_in               [INSTANCES];
  logic                                             halt_out               [INSTANCES];
  logic                                             halt_in                [INSTANCES];
  logic                                             line_trigger           [INSTANCES];
  index_t                                           line_event             [INSTANCES];
  logic                                             fault                  [INSTANCES];

  // Links, wired as a pair, a trio with the second slave, or each alone
  bit                                               pair = 1'b0;
  bit                                               trio = 1'b0;
  kdb_tx_sync_t                                     inject_word = '0;
  bit                                               force_halt_in          [INSTANCES];
  bit                                               force_ready_low = 1'b0;

  assign sync_in[MASTER] = '0;
  assign sync_in[SLAVE] = pair ? sync_out[MASTER] : inject_word;
  assign sync_in[SLAVE2] = trio ? sync_out[MASTER] : '0;
  assign ready_in[MASTER] = pair ? ready_out[SLAVE] && (!trio || ready_out[SLAVE2]) : !force_ready_low;
  assign ready_in[SLAVE] = 1'b1;
  assign ready_in[SLAVE2] = 1'b1;
  assign halt_in[MASTER] = (pair && halt_out[SLAVE]) || (trio && halt_out[SLAVE2])
      || force_halt_in[MASTER];
  assign halt_in[SLAVE] = (pair && halt_out[MASTER]) || (trio && halt_out[SLAVE2])
      || force_halt_in[SLAVE];
  assign halt_in[SLAVE2] = (trio && (halt_out[MASTER] || halt_out[SLAVE])) || force_halt_in[SLAVE2];

  for (genvar inst = 0; inst < INSTANCES; inst++) begin : g_inst
    assign rst_dut_n[inst] = rst_n && !reset_one[inst];

    kdb_tx_sequencer #(
        .CFG          (KDB_TX_CFG),
        .ctrl_t       (kdb_tx_ctrl_t),
        .status_t     (kdb_tx_seq_status_t),
        .evt_t        (kdb_tx_evt_t),
        .fetch_req_t  (kdb_tx_fetch_req_t),
        .fetch_rsp_t  (kdb_tx_fetch_rsp_t),
        .calc_req_t   (kdb_tx_calc_req_t),
        .calc_rsp_t   (kdb_tx_calc_rsp_t),
        .fire_ctrl_t  (kdb_tx_fire_ctrl_t),
        .fire_status_t(kdb_tx_fire_status_t)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_dut_n[inst]),
        .sync_master   (1'(inst == MASTER)),
        .fault_i       (fault[inst]),
        .ctrl_i        (ctrl[inst]),
        .status_o      (status[inst]),
        .evt_o         (evt[inst]),
        .fetch_req_o   (fetch_req[inst]),
        .fetch_rsp_i   (fetch_rsp[inst]),
        .calc_req_o    (calc_req[inst]),
        .calc_rsp_i    (calc_rsp[inst]),
        .wave_len_i    (wave_len[inst]),
        .fire_ctrl_o   (fire_ctrl[inst]),
        .fire_status_i (fire_status[inst]),
        .sync_o        (sync_out[inst]),
        .sync_i        (sync_in[inst]),
        .ready_o       (ready_out[inst]),
        .ready_i       (ready_in[inst]),
        .halt_o        (halt_out[inst]),
        .halt_i        (halt_in[inst]),
        .line_trigger_o(line_trigger[inst]),
        .line_event_o  (line_event[inst])
    );
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Stand-in state: register file, event memory, delay calculator, fire unit
  kdb_tx_desc_t mem             [        2] [256];
  int           calc_latency    [INSTANCES];
  longint       calc_due        [INSTANCES];
  bit           calc_busy       [INSTANCES];
  kdb_tx_desc_t calc_desc       [INSTANCES];
  longint       busy_end        [INSTANCES];
  bit           busy_inject     [INSTANCES];
  bit           run_write       [INSTANCES];
  bit           run_value       [INSTANCES];
  bit           abort_write     [INSTANCES];
  bit           flip_write      [INSTANCES];
  int           regs_page       [INSTANCES];
  int           regs_frame_first[INSTANCES];
  int           regs_frames     [INSTANCES];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int i = 0; i < INSTANCES; i++) begin
      // Control pulses in w + 1, CTRL.run cleared the cycle after run_clear
      ctrl[i].run_set       <= run_write[i] && run_value[i];
      ctrl[i].abort_request <= abort_write[i];
      ctrl[i].flip          <= flip_write[i];
      if (run_write[i]) begin
        ctrl[i].run <= run_value[i];
      end else if (evt[i].run_clear) begin
        ctrl[i].run <= 1'b0;
      end
      if (status[i].running) begin
        regs_page[i] = int'(status[i].page);
      end
      ctrl[i].page        <= page_t'(regs_page[i]);
      ctrl[i].frame_first <= index_t'(regs_frame_first[i]);
      ctrl[i].frames      <= FRAMES_W'(regs_frames[i]);
      run_write[i]   = 1'b0;
      abort_write[i] = 1'b0;
      flip_write[i]  = 1'b0;

      // Event memory answers one cycle after the fetch
      fetch_rsp[i].valid <= fetch_req[i].valid;
      if (fetch_req[i].valid) begin
        fetch_rsp[i].desc <= mem[fetch_req[i].page][fetch_req[i].index];
      end

      // Delay calculator, largest delay and enable taken from descriptor word 7
      // A latency of 0 draws one per request within the limit of the contract.
      calc_rsp[i].done <= 1'b0;
      if (calc_req[i].valid) begin
        calc_busy[i] <= 1'b1;
        calc_due[i]  <= cycle + (calc_latency[i] > 0 ? calc_latency[i] : $urandom_range(20, 254));
        calc_desc[i] <= calc_req[i].desc;
      end else if (calc_busy[i] && calc_due[i] == cycle + 1) begin
        calc_busy[i]            <= 1'b0;
        calc_rsp[i].done        <= 1'b1;
        calc_rsp[i].largest     <= calc_desc[i].reserved7[DELAY_W-1:0];
        calc_rsp[i].any_enabled <= calc_desc[i].reserved7[DELAY_W];
      end

      // Fire unit, busy from the start until the last clock of the event
      fire_status[i].busy_error <= fire_ctrl[i].start && busy_inject[i];
      if (fire_ctrl[i].clamp) begin
        busy_end[i] <= cycle + 1;
      end else if (fire_ctrl[i].start
          && calc_rsp[i].any_enabled && wave_len[i][fire_ctrl[i].waveform] != 0) begin
        busy_end[i] <= cycle + FIRE_LATENCY + calc_rsp[i].largest
            + wave_len[i][fire_ctrl[i].waveform];
      end else if (fire_ctrl[i].start) begin
        busy_end[i] <= cycle + 1;
      end
    end
  end

  // Idle from the first cycle after the last clock of the event
  always @* begin
    for (int i = 0; i < INSTANCES; i++) begin
      fire_status[i].idle = cycle >= busy_end[i];
    end
  end

  // Records of what the instances did
  word_rec_t    words            [INSTANCES] [$];
  longint       starts           [INSTANCES] [$];
  fetch_rec_t   fetches          [INSTANCES] [$];
  trigger_rec_t triggers         [INSTANCES] [$];
  halt_rec_t    halts            [INSTANCES] [$];
  longint       stops            [INSTANCES] [$];
  longint       clamp_rises      [INSTANCES] [$];
  longint       halt_rises       [INSTANCES] [$];
  longint       run_falls        [INSTANCES] [$];
  longint       dones            [INSTANCES] [$];
  longint       fault_flags      [INSTANCES] [$];
  int           frames_seen      [INSTANCES];
  bit           clamp_prev       [INSTANCES];
  bit           halt_prev        [INSTANCES];
  bit           run_prev         [INSTANCES];
  int           stray_events = 0;

  always @(negedge clk) begin
    for (int i = 0; i < INSTANCES; i++) begin
      if (rst_dut_n[i]) begin
        if (sync_out[i] != '0) words[i].push_back('{cycle, kdb_tx_sync_t'(sync_out[i])});
        if (fire_ctrl[i].start) starts[i].push_back(cycle);
        if (fetch_req[i].valid)
          fetches[i].push_back('{cycle, fetch_req[i].page, fetch_req[i].index});
        if (line_trigger[i]) triggers[i].push_back('{cycle, line_event[i]});
        if (!line_trigger[i] && line_event[i] != '0) stray_events++;
        if (evt[i].halt) begin
          halts[i].push_back('{cycle, int'(evt[i].halt_cause), evt[i].halt_page, evt[i].halt_index
                             });
        end
        if (evt[i].flag[FLAG_STOPPED]) stops[i].push_back(cycle);
        if (evt[i].flag[FLAG_HV_FAULT]) fault_flags[i].push_back(cycle);
        if (evt[i].frame_started) frames_seen[i]++;
        if (fire_ctrl[i].clamp && !clamp_prev[i]) clamp_rises[i].push_back(cycle);
        if (halt_out[i] && !halt_prev[i]) halt_rises[i].push_back(cycle);
        if (!status[i].running && run_prev[i]) run_falls[i].push_back(cycle);
        if (calc_rsp[i].done) dones[i].push_back(cycle);
      end
      clamp_prev[i] = fire_ctrl[i].clamp;
      halt_prev[i]  = halt_out[i];
      run_prev[i]   = status[i].running;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Checks and groups
  function automatic void check(bit ok, string what);
    if (!ok) begin
      group_errors++;
      if (group_errors <= 12) $display("  error at cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_group(string name);
    if (group_errors == 0) begin
      passed++;
      $display("pass %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, group_errors);
    end
    group_errors = 0;
  endtask

  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Register writes, w is the cycle of the call
  task automatic write_run(int inst, bit value);
    if (value && (fault[inst] || status[inst].stopping)) begin
      $display("  run write refused on instance %0d at cycle %0d", inst, cycle);
    end else begin
      run_write[inst] = 1'b1;
      run_value[inst] = value;
    end
  endtask

  task automatic write_abort(int inst);
    abort_write[inst] = 1'b1;
  endtask

  task automatic write_flip(int inst);
    if (inst == MASTER && ctrl[inst].run) flip_write[inst] = 1'b1;
  endtask

  function automatic void clear_records();
    for (int i = 0; i < INSTANCES; i++) begin
      words[i].delete();
      starts[i].delete();
      fetches[i].delete();
      triggers[i].delete();
      halts[i].delete();
      stops[i].delete();
      clamp_rises[i].delete();
      halt_rises[i].delete();
      run_falls[i].delete();
      dones[i].delete();
      fault_flags[i].delete();
      frames_seen[i] = 0;
    end
    stray_events = 0;
  endfunction

  // Descriptor with the stand-in calculator's largest delay in word 7
  function automatic kdb_tx_desc_t make_desc(int pri, int repeats, bit last, bit trigger_enable,
                                             int offset, int largest, bit any_enabled,
                                             int waveform);
    kdb_tx_desc_t desc;
    desc                = '0;
    desc.mode           = MODE_FOCUSED;
    desc.waveform       = WAVE_SEL_W'(waveform);
    desc.trigger_enable = trigger_enable;
    desc.last_in_frame  = last;
    desc.repeats        = REPEAT_W'(repeats);
    desc.first_element  = '0;
    desc.last_element   = 8'd255;
    desc.pri            = PRI_W'(pri);
    desc.trigger_offset = OFFSET_W'(offset);
    desc.reserved7      = {15'd0, any_enabled, DELAY_W'(largest)};
    return desc;
  endfunction

  // Reference walk of the master through the event list
  ref_event_t ref_events [$];
  longint     ref_stop_t;

  function automatic void ref_walk(longint t0, int page, int frame_first, int frames,
                                   longint clear_w, longint flip_w, int limit);
    int     index = frame_first;
    int     repeat_count = 0;
    int     frames_started = 0;
    bit     frame = 1'b1;
    bit     flip_done = 1'b0;
    longint t = t0;
    ref_events.delete();
    ref_stop_t = -1;
    for (int n = 0; n < limit; n++) begin
      kdb_tx_desc_t desc;
      ref_event_t   entry;
      if (frame && ((clear_w >= 0 && clear_w <= t - 6)
          || (frames != 0 && frames_started == frames))) begin
        ref_stop_t = t;
        break;
      end
      entry.t     = t;
      entry.page  = page;
      entry.index = index;
      entry.frame = frame;
      frames_started += int'(frame);
      desc = mem[page][index];
      if (repeat_count < int'(desc.repeats)) begin
        repeat_count++;
        frame = 1'b0;
      end else if (desc.last_in_frame) begin
        repeat_count = 0;
        index = frame_first;
        frame = 1'b1;
        if (flip_w >= 0 && flip_w <= t - 6 && !flip_done) begin
          page ^= 1;
          flip_done = 1'b1;
        end
      end else begin
        repeat_count = 0;
        index = (index + 1) % 256;
        frame = 1'b0;
      end
      entry.next_page  = page;
      entry.next_index = index;
      ref_events.push_back(entry);
      t += longint'(desc.pri);
    end
  endfunction

  function automatic longint max_of(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Compare one instance's records with the reference walk
  function automatic void check_instance(int inst, longint prepare_cycle, int page0,
                                         int frame_first, bit expect_stop);
    int k;
    int trigger_count = 0;
    check(fetches[inst].size() >= 1, $sformatf("instance %0d: no fetch", inst));
    if (fetches[inst].size() >= 1) begin
      check(
          fetches[inst][0].cycle == prepare_cycle + 2
            && fetches[inst][0].page == page_t'(page0)
            && fetches[inst][0].index == index_t'(frame_first),
          $sformatf(
          "instance %0d: first fetch at %0d of %0d/%0d, expected %0d of %0d/%0d",
          inst,
          fetches[inst][0].cycle,
          fetches[inst][0].page,
          fetches[inst][0].index,
          prepare_cycle + 2,
          page0,
          frame_first
          ));
    end
    check(starts[inst].size() == ref_events.size(), $sformatf(
          "instance %0d: %0d starts, expected %0d", inst, starts[inst].size(), ref_events.size()));
    check(
        fetches[inst].size() == ref_events.size() + 1, $sformatf(
        "instance %0d: %0d fetches, expected %0d", inst, fetches[inst].size(), ref_events.size() + 1
        ));
    for (k = 0; k < ref_events.size(); k++) begin
      kdb_tx_desc_t desc = mem[ref_events[k].page][ref_events[k].index];
      if (k < starts[inst].size()) begin
        check(starts[inst][k] == ref_events[k].t - 3, $sformatf(
              "instance %0d: start %0d at %0d, expected %0d",
              inst,
              k,
              starts[inst][k],
              ref_events[k].t - 3
              ));
      end
      if (k + 1 < fetches[inst].size()) begin
        check(
            fetches[inst][k+1].cycle == ref_events[k].t - 2
              && fetches[inst][k+1].page == page_t'(ref_events[k].next_page)
              && fetches[inst][k+1].index == index_t'(ref_events[k].next_index),
            $sformatf(
            "instance %0d: fetch after start %0d at %0d of %0d/%0d, expected %0d of %0d/%0d",
            inst,
            k,
            fetches[inst][k+1].cycle,
            fetches[inst][k+1].page,
            fetches[inst][k+1].index,
            ref_events[k].t - 2,
            ref_events[k].next_page,
            ref_events[k].next_index
            ));
      end
      if (desc.trigger_enable) begin
        if (trigger_count < triggers[inst].size()) begin
          check(
              triggers[inst][trigger_count].cycle == ref_events[k].t + longint'(desc.trigger_offset)
                && triggers[inst][trigger_count].index == index_t'(ref_events[k].index),
              $sformatf(
              "instance %0d: trigger of start %0d at %0d event %0d, expected %0d event %0d",
              inst,
              k,
              triggers[inst][trigger_count].cycle,
              triggers[inst][trigger_count].index,
              ref_events[k].t + longint'(desc.trigger_offset),
              ref_events[k].index
              ));
        end
        trigger_count++;
      end
    end
    check(triggers[inst].size() == trigger_count, $sformatf(
          "instance %0d: %0d triggers, expected %0d", inst, triggers[inst].size(), trigger_count));
    check(stray_events == 0, "line_event nonzero without line_trigger");
    check(halts[inst].size() == 0, $sformatf("instance %0d: unexpected halt", inst));
    check(halt_rises[inst].size() == 0, $sformatf("instance %0d: halt_out rose", inst));
    if (expect_stop) begin
      longint last_t = ref_events[$].t;
      kdb_tx_desc_t last_desc = mem[ref_events[$].page][ref_events[$].index];
      longint last_end = last_t;
      longint stop_cycle;
      if (last_desc.reserved7[DELAY_W] && wave_len[inst][last_desc.waveform] != 0) begin
        last_end = last_t + longint'(last_desc.reserved7[DELAY_W-1:0])
            + longint'(wave_len[inst][last_desc.waveform]);
      end
      stop_cycle = max_of(ref_stop_t - 3, last_end);
      check(stops[inst].size() == 1 && stops[inst][0] == stop_cycle, $sformatf(
            "instance %0d: stop end at %0d, expected %0d",
            inst,
            stops[inst].size() > 0 ? stops[inst][0] : -1,
            stop_cycle
            ));
      check(run_falls[inst].size() == 1 && run_falls[inst][0] == stop_cycle + 1, $sformatf(
            "instance %0d: running fell at %0d, expected %0d",
            inst,
            run_falls[inst].size() > 0 ? run_falls[inst][0] : -1,
            stop_cycle + 1
            ));
      check(!ctrl[inst].run, $sformatf("instance %0d: CTRL.run still set", inst));
    end
    k = 0;
    foreach (ref_events[n]) k += int'(ref_events[n].frame);
    check(frames_seen[inst] == k, $sformatf(
          "instance %0d: %0d frame starts, expected %0d", inst, frames_seen[inst], k));
  endfunction

  // Check a whole run: the master's words and each instance against the reference
  task automatic check_run(longint prepare_cycle, int page0, int frame_first, int frames,
                           longint clear_w, longint flip_w, bit with_slave, bit expect_stop);
    longint t0;
    longint ready_cycle;
    int     n_words;
    check(words[MASTER].size() >= 2, "fewer than two sync words");
    if (words[MASTER].size() < 2) return;
    check(
        words[MASTER][0].cycle == prepare_cycle
          && words[MASTER][0].word.command == SYNC_PREPARE
          && words[MASTER][0].word.page == page_t'(page0)
          && words[MASTER][0].word.index == index_t'(frame_first)
          && !words[MASTER][0].word.frame,
        $sformatf(
        "prepare word at %0d %h, expected at %0d",
        words[MASTER][0].cycle,
        words[MASTER][0].word,
        prepare_cycle
        ));

    // First start when the master's delays are ready and ready_in is high
    ready_cycle = dones[MASTER].size() > 0 ? dones[MASTER][0] + READY_AFTER_DONE : 0;
    if (with_slave && dones[SLAVE].size() > 0) begin
      ready_cycle = max_of(ready_cycle, dones[SLAVE][0] + READY_AFTER_DONE + 1);
    end
    ready_cycle = max_of(ready_cycle, prepare_cycle + 3);
    t0 = ready_cycle + 5;
    ref_walk(t0, page0, frame_first, frames, clear_w, flip_w, 10000);
    n_words = ref_events.size() + 1 + (expect_stop ? 1 : 0);
    check(words[MASTER].size() == n_words, $sformatf(
          "%0d sync words, expected %0d", words[MASTER].size(), n_words));
    for (int k = 0; k < ref_events.size() && k + 1 < words[MASTER].size(); k++) begin
      kdb_tx_sync_t word = words[MASTER][k+1].word;
      check(
          words[MASTER][k+1].cycle == ref_events[k].t - 4 && word.command == SYNC_START
            && word.frame == ref_events[k].frame
            && word.page == page_t'(ref_events[k].next_page)
            && word.index == index_t'(ref_events[k].next_index),
          $sformatf(
          "start word %0d at %0d %h, expected at %0d frame %0d next %0d/%0d",
          k,
          words[MASTER][k+1].cycle,
          word,
          ref_events[k].t - 4,
          ref_events[k].frame,
          ref_events[k].next_page,
          ref_events[k].next_index
          ));
    end
    if (expect_stop && words[MASTER].size() == n_words) begin
      check(
          words[MASTER][$].cycle == ref_stop_t - 4 && SYNC_W'(words[MASTER][$].word) == SYNC_W'(SYNC_STOP),
          $sformatf(
          "stop word at %0d %h, expected at %0d",
          words[MASTER][$].cycle,
          words[MASTER][$].word,
          ref_stop_t - 4
          ));
    end
    check(expect_stop == (ref_stop_t >= 0), "reference walk did not stop as planned");
    check_instance(MASTER, prepare_cycle, page0, frame_first, expect_stop);
    if (with_slave) check_instance(SLAVE, prepare_cycle, page0, frame_first, expect_stop);
  endtask

  task automatic wait_idle(int inst);
    while (status[inst].running) @(negedge clk);
    wait_cycles(4);
  endtask

  task automatic wait_first_word(int inst, bit start_only);
    kdb_tx_sync_t word;
    forever begin
      @(negedge clk);
      word = kdb_tx_sync_t'(sync_out[inst]);
      if (word != '0 && (!start_only || word.command == SYNC_START)) break;
    end
  endtask

  // Reset every instance and check halt_out around the release
  task automatic reset_all();
    rst_n = 1'b0;
    for (int i = 0; i < INSTANCES; i++) begin
      reset_one[i]              = 1'b0;
      fault[i]                  = 1'b0;
      force_halt_in[i]          = 1'b0;
      busy_inject[i]            = 1'b0;
      busy_end[i]               = 0;
      calc_busy[i]              = 1'b0;
      calc_latency[i]           = 0;
      ctrl[i]                   = '0;
      fetch_rsp[i]              = '0;
      calc_rsp[i]               = '0;
      fire_status[i].busy_error = 1'b0;
    end
    pair            = 1'b0;
    trio            = 1'b0;
    inject_word     = '0;
    force_ready_low = 1'b0;
    repeat (3) @(negedge clk);
    for (int i = 0; i < INSTANCES; i++) begin
      check(halt_out[i] && !ready_out[i] && !line_trigger[i] && sync_out[i] == '0,
            "outputs not at their reset values in reset");
    end
    rst_n = 1'b1;
    #0.1;
    for (int i = 0; i < INSTANCES; i++)
      check(halt_out[i], "halt_out low before the first edge after release");
    @(negedge clk);
    for (int i = 0; i < INSTANCES; i++)
      check(!halt_out[i], "halt_out high after the first edge after release");
    wait_cycles(2);
    clear_records();
  endtask

  // Halt relations of the specification for a halt of its own at h
  function automatic void check_own_halt(int inst, int cause, int page, int index, string what);
    longint h;
    check(halts[inst].size() == 1, $sformatf(
          "%s: %0d halts on instance %0d", what, halts[inst].size(), inst));
    if (halts[inst].size() < 1) return;
    h = halts[inst][0].cycle;
    check(halts[inst][0].cause == cause, $sformatf(
          "%s: cause %0d, expected %0d", what, halts[inst][0].cause, cause));
    check(halts[inst][0].page == page_t'(page) && halts[inst][0].index == index_t'(index),
          $sformatf(
          "%s: halt event %0d/%0d, expected %0d/%0d",
          what,
          halts[inst][0].page,
          halts[inst][0].index,
          page,
          index
          ));
    check(halt_rises[inst].size() == 1 && halt_rises[inst][0] == h + 1, $sformatf(
          "%s: halt_out rise not at h + 1", what));
    check(run_falls[inst].size() == 1 && run_falls[inst][0] == h + 1, $sformatf(
          "%s: running fall not at h + 1", what));
    check(clamp_rises[inst].size() == 1 && clamp_rises[inst][0] == h + 2, $sformatf(
          "%s: clamp rise at %0d, expected h + 2 = %0d",
          what,
          clamp_rises[inst].size() > 0 ? clamp_rises[inst][0] : -1,
          h + 2
          ));
    for (int n = 0; n < starts[inst].size(); n++) begin
      check(starts[inst][n] < h, $sformatf("%s: start at or after h", what));
    end
  endfunction

  // Event table of the tests
  task automatic load_events();
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 256; i++) mem[p][i] = make_desc(512, 0, 1'b0, 1'b0, 0, 10, 1'b1, 0);
    end

    // A frame with repeats, a receive-only event and an exact fit of the PRI
    mem[0][3]   = make_desc(512, 2, 1'b0, 1'b1, 100, 300, 1'b1, 0);
    mem[0][4]   = make_desc(512, 0, 1'b0, 1'b0, 0, 60000, 1'b1, 1);
    mem[0][5]   = make_desc(700, 1, 1'b1, 1'b1, 699, 660, 1'b1, 0);

    // One-event frames on both pages
    mem[0][10]  = make_desc(512, 0, 1'b1, 1'b1, 0, 200, 1'b1, 0);
    mem[1][10]  = make_desc(600, 0, 1'b1, 1'b1, 5, 200, 1'b1, 0);

    // Overrun by one clock
    mem[0][30]  = make_desc(512, 0, 1'b0, 1'b0, 0, 100, 1'b1, 0);
    mem[0][31]  = make_desc(800, 0, 1'b1, 1'b0, 0, 761, 1'b1, 0);

    // Repeated event for the busy, fault and halt_in cases
    mem[0][40]  = make_desc(512, 255, 1'b1, 1'b1, 20, 100, 1'b1, 0);

    // Index 255 followed by index 0
    mem[0][254] = make_desc(512, 0, 1'b0, 1'b1, 3, 10, 1'b1, 0);
    mem[0][255] = make_desc(512, 1, 1'b0, 1'b0, 0, 10, 1'b0, 3);
    mem[0][0]   = make_desc(600, 0, 1'b1, 1'b1, 599, 10, 1'b1, 0);

    // Pair run
    mem[0][50]  = make_desc(512, 1, 1'b0, 1'b1, 10, 150, 1'b1, 0);
    mem[0][51]  = make_desc(520, 0, 1'b1, 1'b1, 519, 150, 1'b1, 2);
  endtask

  // Runs of a lone master
  task automatic test_walk();
    longint w;
    reset_all();
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = 3;
    regs_frames[MASTER] = 3;
    w = cycle;
    write_run(MASTER, 1'b1);
    wait_cycles(3);
    wait_idle(MASTER);
    check_run(w + 3, 0, 3, 3, -1, -1, 1'b0, 1'b1);
    $display("walk: %0d starts, %0d triggers, %0d frames", starts[MASTER].size(),
             triggers[MASTER].size(), frames_seen[MASTER]);
    finish_group("walk: repeats, frame loop, receive-only event, triggers, stop at FRAMES");
  endtask

  task automatic test_wrap();
    longint w;
    reset_all();
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = 254;
    regs_frames[MASTER] = 2;
    w = cycle;
    write_run(MASTER, 1'b1);
    wait_cycles(3);
    wait_idle(MASTER);
    check_run(w + 3, 0, 254, 2, -1, -1, 1'b0, 1'b1);
    finish_group("index 255 followed by 0, event without enabled elements, two frames");
  endtask

  task automatic test_stop_and_flip(bit late);
    longint w;
    longint t0;
    longint t_flip;
    longint flip_w;
    longint clear_w;
    int     page0;
    reset_all();
    regs_page[MASTER] = late ? 1 : 0;
    regs_frame_first[MASTER] = 10;
    regs_frames[MASTER] = 0;
    page0 = regs_page[MASTER];
    w = cycle;
    write_run(MASTER, 1'b1);
    wait_first_word(MASTER, 1'b1);
    t0 = cycle + 4;

    // Flip at the edge of the choice of event 2, then clear RUN at the edge of the frame end
    t_flip = t0 + longint'(mem[page0][10].pri);
    flip_w = late ? t_flip - 5 : t_flip - 6;
    wait_until(flip_w);
    write_flip(MASTER);
    ref_walk(t0, page0, 10, 0, -1, flip_w, 4);
    clear_w = late ? ref_events[3].t - 5 : ref_events[3].t - 6;
    if (late) begin
      wait_until(t_flip - 3);
      check(status[MASTER].flip_pending, "late flip not pending after the choice");
    end else begin
      wait_until(t_flip - 4);
      check(status[MASTER].page == page_t'(page0), "page changed before the start word");
      @(negedge clk);
      check(status[MASTER].page == page_t'(page0 ^ 1), "page not changed after the start word");
    end
    wait_until(clear_w);
    write_run(MASTER, 1'b0);
    wait_idle(MASTER);
    check_run(w + 3, page0, 10, 0, clear_w, flip_w, 1'b0, 1'b1);
    check(!status[MASTER].flip_pending, "flip still pending after the run");
    $display("stop and flip%s: %0d starts, stop word at %0d", late ? ", one cycle late" : "",
             starts[MASTER].size(), ref_stop_t - 4);
    finish_group(
        late ? "stop and flip one cycle late: both at the next frame"
                      : "stop and flip at the last cycle: both at this frame");
  endtask

  task automatic run_until_halt(int inst);
    longint limit = cycle + 4000;
    while (halts[inst].size() == 0 && cycle < limit) @(negedge clk);
    wait_cycles(6);
  endtask

  task automatic test_range();
    string names[6] = '{
        "mode 2",
        "mode 3",
        "PRI 511",
        "offset equal to PRI",
        "first element above last",
        "first event out of range"
    };
    for (int kind = 0; kind < 6; kind++) begin
      kdb_tx_desc_t bad = make_desc(512, 0, 1'b1, 1'b0, 0, 10, 1'b1, 0);
      int bad_index = kind == 5 ? 22 : 21;
      longint w;
      case (kind)
        0: bad.mode = MODE_RESERVED2;
        1: bad.mode = MODE_RESERVED3;
        2: bad.pri = PRI_W'(511);
        3: bad.trigger_offset = bad.pri;
        4: begin
          bad.first_element = 8'd9;
          bad.last_element  = 8'd8;
        end
        default: begin
          bad.first_element = 8'd200;
          bad.last_element  = 8'd100;
        end
      endcase
      mem[0][20] = make_desc(512, 0, 1'b0, 1'b1, 7, 10, 1'b1, 0);
      mem[0][bad_index] = bad;
      reset_all();
      regs_page[MASTER] = 0;
      regs_frame_first[MASTER] = kind == 5 ? 22 : 20;
      regs_frames[MASTER] = 0;
      w = cycle;
      write_run(MASTER, 1'b1);
      run_until_halt(MASTER);
      check_own_halt(MASTER, FLAG_RANGE, 0, bad_index, names[kind]);
      if (kind == 5) begin
        check(starts[MASTER].size() == 0, "first event out of range: it started");
        check(halts[MASTER].size() == 1 && halts[MASTER][0].cycle == w + 3 + 4,
              "first event out of range: halt not at P + 4");
      end else begin
        check(starts[MASTER].size() == 1, $sformatf(
              "%s: %0d starts, expected 1", names[kind], starts[MASTER].size()));
        check(
            halts[MASTER].size() == 1 && starts[MASTER].size() == 1
              && halts[MASTER][0].cycle == starts[MASTER][0] + 3,
            $sformatf("%s: halt not in the cycle after the fetch response", names[kind]));
      end
      check(!ctrl[MASTER].run, "CTRL.run still set after a halt");
      mem[0][bad_index] = make_desc(512, 0, 1'b0, 1'b0, 0, 10, 1'b1, 0);
    end
    finish_group("range checks: mode 2 and 3, PRI, trigger offset, aperture, first event");
  endtask

  task automatic test_overrun();
    reset_all();
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = 30;
    regs_frames[MASTER] = 0;
    write_run(MASTER, 1'b1);
    run_until_halt(MASTER);
    check_own_halt(MASTER, FLAG_OVERRUN, 0, 31, "overrun");
    check(starts[MASTER].size() == 1, "overrun: the failing event started");
    check(
        dones[MASTER].size() == 2 && halts[MASTER].size() == 1
          && halts[MASTER][0].cycle == dones[MASTER][1] + 1,
        "overrun: halt not in the cycle after the calculation's done");
    finish_group(
        "overrun: largest delay plus waveform one clock above the PRI halts before the start");
  endtask

  task automatic test_busy();
    reset_all();
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = 40;
    regs_frames[MASTER] = 0;
    write_run(MASTER, 1'b1);
    while (starts[MASTER].size() < 2) @(negedge clk);
    wait_cycles(10);
    busy_inject[MASTER] = 1'b1;
    run_until_halt(MASTER);
    check_own_halt(MASTER, FLAG_BUSY, 0, 40, "busy");
    check(
        starts[MASTER].size() == 3 && halts[MASTER].size() == 1
          && halts[MASTER][0].cycle == starts[MASTER][2] + 1,
        "busy: halt not at T_k - 2 of the third start");
    check(triggers[MASTER].size() == 2, $sformatf(
          "busy: %0d triggers, expected the first two only", triggers[MASTER].size()));
    finish_group("busy backstop: halt at T_k - 2, clamp from T_k");
  endtask

  // A halt in h cuts a trigger due at the ports from h + 2
  task automatic test_trigger_cut();
    for (int late = 0; late < 2; late++) begin
      longint t_second;
      longint h;
      reset_all();
      regs_page[MASTER] = 0;
      regs_frame_first[MASTER] = 40;
      regs_frames[MASTER] = 0;
      write_run(MASTER, 1'b1);
      while (words[MASTER].size() < 3) @(negedge clk);
      t_second = words[MASTER][2].cycle + 4;
      h = t_second + longint'(mem[0][40].trigger_offset) - 2 + late;
      wait_until(h - 1);
      write_abort(MASTER);
      wait_cycles(30);
      check(
          halts[MASTER].size() == 1 && halts[MASTER][0].cycle == h
            && halts[MASTER][0].cause == FLAG_ABORT,
          "trigger cut: abort halt not at w + 1");
      check(triggers[MASTER].size() == 1 + late, $sformatf(
            "trigger cut: %0d triggers with the halt %0d cycles before it, expected %0d",
            triggers[MASTER].size(),
            2 - late,
            1 + late
            ));
    end
    finish_group("halt in h cuts a trigger from h + 2 and keeps one in h + 1");
  endtask

  task automatic test_fault();
    longint x;
    reset_all();
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = 40;
    write_run(MASTER, 1'b1);
    while (starts[MASTER].size() < 2) @(negedge clk);
    wait_cycles(37);

    // Drive the synchronized level just after the edge, as its flop does
    @(posedge clk);
    #0.1;
    x = cycle;
    fault[MASTER] = 1'b1;
    repeat (20) @(posedge clk);
    #0.1;
    fault[MASTER] = 1'b0;
    wait_cycles(4);
    check_own_halt(MASTER, FLAG_HV_FAULT, 0, 40, "fault");
    check(halts[MASTER].size() == 1 && halts[MASTER][0].cycle == x,
          "fault: halt not in the first cycle of the level");
    check(fault_flags[MASTER].size() == 20, $sformatf(
          "fault: flag set in %0d cycles, expected 20", fault_flags[MASTER].size()));
    check(status[MASTER].running == 1'b0, "fault: still running");
    finish_group("hv_fault level: halt in its first cycle, flag every cycle while high");
  endtask

  task automatic test_halt_in_alone();
    longint j;
    longint y;
    reset_all();
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = 40;
    regs_frames[MASTER] = 0;

    // Armed master waits for halt_in low and is not halted by it
    force_halt_in[MASTER] = 1'b1;
    write_run(MASTER, 1'b1);
    wait_cycles(60);
    check(words[MASTER].size() == 0, "prepare word sent while halt_in high");
    check(halts[MASTER].size() == 0 && status[MASTER].armed, "armed master halted by halt_in");
    force_halt_in[MASTER] = 1'b0;
    y = cycle;
    wait_cycles(3);
    check(words[MASTER].size() == 1 && words[MASTER][0].cycle == y + 1,
          "prepare word not in the cycle after halt_in fell");
    finish_group("start refused while halt_in high, armed master not halted");

    // Active master halts at j + 1 and clamps at once
    while (starts[MASTER].size() < 2) @(negedge clk);
    wait_cycles(100);
    j = cycle;
    force_halt_in[MASTER] = 1'b1;
    @(negedge clk);
    force_halt_in[MASTER] = 1'b0;
    wait_cycles(8);
    check(
        halts[MASTER].size() == 1 && halts[MASTER][0].cycle == j + 1
          && halts[MASTER][0].cause == FLAG_HALT_IN,
        "halt_in: halt not at j + 1 with its cause");
    check(clamp_rises[MASTER].size() == 1 && clamp_rises[MASTER][0] == j + 1,
          "halt_in: clamp not raised at j + 1");
    check(halt_rises[MASTER].size() == 1 && halt_rises[MASTER][0] == j + 2,
          "halt_in: halt_out not at j + 2");
    finish_group("halt_in while active: halt at j + 1, clamp from j + 2 at the ports");
  endtask

  task automatic inject(kdb_tx_sync_e command, int page, int index);
    kdb_tx_sync_t word;
    word = '0;
    word.command = command;
    word.page = page_t'(page);
    word.index = index_t'(index);
    inject_word = word;
    @(negedge clk);
    inject_word = '0;
  endtask

  task automatic test_slave_words();
    longint x;
    reset_all();

    // A word to an idle slave that has not halted
    x = cycle;
    inject(SYNC_PREPARE, 0, 10);
    wait_cycles(4);
    check(
        halts[SLAVE].size() == 1 && halts[SLAVE][0].cycle == x + 1
          && halts[SLAVE][0].cause == FLAG_SYNC && halts[SLAVE][0].index == '0,
        "word on an idle slave: no sync halt at the next cycle with event 0");

    // Words on a halted slave are ignored until RUN is set
    inject(SYNC_START, 0, 10);
    inject(SYNC_PREPARE, 1, 20);
    inject(SYNC_STOP, 0, 0);
    wait_cycles(4);
    check(halts[SLAVE].size() == 1, $sformatf(
          "words on a halted slave: %0d halts, expected the first only", halts[SLAVE].size()));
    check(halt_rises[SLAVE].size() == 1 && halt_out[SLAVE] && !status[SLAVE].running,
          "words on a halted slave: halt_out or running changed");

    // Start while armed
    clear_records();
    write_run(SLAVE, 1'b1);
    wait_cycles(4);
    check(halt_out[SLAVE] == 1'b0 && ready_out[SLAVE],
          "armed slave with halt_out high or not ready");
    x = cycle;
    inject(SYNC_START, 0, 10);
    wait_cycles(4);
    check(
        halts[SLAVE].size() == 1 && halts[SLAVE][0].cycle == x + 1
          && halts[SLAVE][0].cause == FLAG_SYNC,
        "start on an armed slave: no sync halt");

    // Start before the delays are ready, halt names the prepared event
    clear_records();
    write_run(SLAVE, 1'b1);
    wait_cycles(4);
    x = cycle;
    inject(SYNC_PREPARE, 1, 10);
    check(!ready_out[SLAVE], "ready_out not low in the cycle after the prepare word");
    wait_cycles(10);
    x = cycle;
    inject(SYNC_START, 0, 10);
    wait_cycles(4);
    check(
        halts[SLAVE].size() == 1 && halts[SLAVE][0].cycle == x + 1
          && halts[SLAVE][0].cause == FLAG_SYNC && halts[SLAVE][0].page == 1'b1
          && halts[SLAVE][0].index == 8'd10,
        "early start: no sync halt naming the prepared event");
    check(starts[SLAVE].size() == 0, "early start: the slave started");

    // Prepare while active, after the delays are ready
    clear_records();
    write_run(SLAVE, 1'b1);
    wait_cycles(4);
    inject(SYNC_PREPARE, 0, 10);
    wait_cycles(2);
    while (!ready_out[SLAVE]) @(negedge clk);
    check(dones[SLAVE].size() >= 1 && cycle == dones[SLAVE][$] + READY_AFTER_DONE + 1, $sformatf(
          "ready_out at %0d, done at %0d (%0d dones)",
          cycle,
          dones[SLAVE].size() > 0 ? dones[SLAVE][$] : -1,
          dones[SLAVE].size()
          ));
    x = cycle;
    inject(SYNC_PREPARE, 0, 11);
    wait_cycles(4);
    check(
        halts[SLAVE].size() == 1 && halts[SLAVE][0].cycle == x + 1
          && halts[SLAVE][0].cause == FLAG_SYNC,
        "prepare while active: no sync halt");

    // Stop on an active slave ends without a halt
    clear_records();
    write_run(SLAVE, 1'b1);
    wait_cycles(4);
    inject(SYNC_PREPARE, 0, 10);
    wait_cycles(2);
    while (!ready_out[SLAVE]) @(negedge clk);
    x = cycle;
    inject(SYNC_STOP, 0, 0);
    wait_cycles(6);
    check(halts[SLAVE].size() == 0 && stops[SLAVE].size() == 1 && stops[SLAVE][0] == x + 1,
          "stop word: no clean stop");
    check(!status[SLAVE].running && !ctrl[SLAVE].run && !halt_out[SLAVE], "stop word: not idle");

    // RUN cleared on an active slave aborts, on an armed one returns to idle
    clear_records();
    write_run(SLAVE, 1'b1);
    wait_cycles(4);
    inject(SYNC_PREPARE, 0, 10);
    wait_cycles(20);
    x = cycle;
    write_run(SLAVE, 1'b0);
    wait_cycles(4);
    check(
        halts[SLAVE].size() == 1 && halts[SLAVE][0].cycle == x + 1
          && halts[SLAVE][0].cause == FLAG_ABORT,
        "RUN cleared on an active slave: no abort");
    clear_records();
    write_run(SLAVE, 1'b1);
    wait_cycles(4);
    write_run(SLAVE, 1'b0);
    wait_cycles(4);
    check(halts[SLAVE].size() == 0 && !status[SLAVE].running && !halt_out[SLAVE],
          "RUN cleared on an armed slave: not a quiet return to idle");
    finish_group(
        "slave words: idle, ignored while halted, armed, early start, prepare while active, stop, RUN cleared");
  endtask

  // A second word in the cycle after the prepare word on an armed slave
  task automatic test_word_after_prepare();
    string names[6] = '{
        "second prepare of the same event",
        "prepare of another event",
        "prepare of an event out of range",
        "start word",
        "stop word",
        "no second word"
    };
    for (int kind = 0; kind < 6; kind++) begin
      longint p;
      longint x;
      longint limit;
      reset_all();
      mem[0][60] = make_desc(512, 0, 1'b1, 1'b0, 0, 10, 1'b1, 0);
      mem[0][60].mode = MODE_RESERVED2;
      write_run(SLAVE, 1'b1);
      wait_cycles(4);
      check(status[SLAVE].armed && ready_out[SLAVE], $sformatf("%s: slave not armed", names[kind]));

      // Send the prepare word in P and the second word in P + 1
      p = cycle;
      inject(SYNC_PREPARE, 1, 10);
      case (kind)
        0: inject(SYNC_PREPARE, 1, 10);
        1: inject(SYNC_PREPARE, 0, 11);
        2: inject(SYNC_PREPARE, 0, 60);
        3: inject(SYNC_START, 1, 10);
        4: inject(SYNC_STOP, 0, 0);
        default: ;
      endcase
      wait_cycles(8);

      // Expect the sync halt in P + 2, the fetch cycle, naming the first word's event
      if (kind < 5) begin
        check_own_halt(SLAVE, FLAG_SYNC, 1, 10, names[kind]);
        check(halts[SLAVE].size() == 1 && halts[SLAVE][0].cycle == p + 2, $sformatf(
              "%s: halt at %0d, expected P + 2 = %0d",
              names[kind],
              halts[SLAVE].size() > 0 ? halts[SLAVE][0].cycle : -1,
              p + 2
              ));
        check(starts[SLAVE].size() == 0, $sformatf("%s: an event started", names[kind]));
        check(!status[SLAVE].running && !ctrl[SLAVE].run && halt_out[SLAVE] && !ready_out[SLAVE],
              $sformatf("%s: slave not halted", names[kind]));
        $display("word after prepare: %s, %0d halts, first at P + %0d cause %0d", names[kind],
                 halts[SLAVE].size(), halts[SLAVE].size() > 0 ? halts[SLAVE][0].cycle - p : 0,
                 halts[SLAVE].size() > 0 ? halts[SLAVE][0].cause : -1);
        continue;
      end

      // Run the control through its fetch, a start and a clean stop
      check(halts[SLAVE].size() == 0, $sformatf("%s: a halt", names[kind]));
      check(
          fetches[SLAVE].size() == 1 && fetches[SLAVE][0].cycle == p + 2
            && fetches[SLAVE][0].page == 1'b1 && fetches[SLAVE][0].index == 8'd10,
          $sformatf("%s: no fetch of event 1/10 in P + 2", names[kind]));
      limit = cycle + 400;
      while (!ready_out[SLAVE] && cycle < limit) @(negedge clk);
      check(ready_out[SLAVE] && dones[SLAVE].size() == 1
              && cycle == dones[SLAVE][0] + READY_AFTER_DONE + 1,
            $sformatf("%s: ready_out not in the second cycle after the done", names[kind]));
      x = cycle;
      inject(SYNC_START, 1, 10);
      wait_cycles(4);
      check(starts[SLAVE].size() == 1 && starts[SLAVE][0] == x + 1, $sformatf(
            "%s: start not in the cycle after the start word", names[kind]));
      check(
          fetches[SLAVE].size() == 2 && fetches[SLAVE][1].cycle == x + 2
            && fetches[SLAVE][1].page == 1'b1 && fetches[SLAVE][1].index == 8'd10,
          $sformatf("%s: no fetch of the named event after the start", names[kind]));
      inject(SYNC_STOP, 0, 0);
      wait_idle(SLAVE);
      check(halts[SLAVE].size() == 0 && stops[SLAVE].size() == 1, $sformatf(
            "%s: %0d halts and %0d stops, expected a clean stop",
            names[kind],
            halts[SLAVE].size(),
            stops[SLAVE].size()
            ));
      check(!ctrl[SLAVE].run && !halt_out[SLAVE], $sformatf(
            "%s: not idle after the stop", names[kind]));
      $display("word after prepare: %s, start at P + %0d, stop at P + %0d", names[kind],
               starts[SLAVE].size() > 0 ? starts[SLAVE][0] - p : -1,
               stops[SLAVE].size() > 0 ? stops[SLAVE][0] - p : -1);
    end
    mem[0][60] = make_desc(512, 0, 1'b0, 1'b0, 0, 10, 1'b1, 0);
    finish_group(
        "word in the cycle after a prepare word: prepare, start or stop halts in P + 2, none runs on");
  endtask

  // A master and a slave wired together
  task automatic start_pair(int slave_latency, longint delay, int frame_first, int frames,
                            output longint prepare_cycle);
    longint w_master;
    longint w_slave;
    reset_all();
    pair = 1'b1;
    calc_latency[SLAVE] = slave_latency;
    regs_page[MASTER] = 0;
    regs_frame_first[MASTER] = frame_first;
    regs_frames[MASTER] = frames;
    w_master = cycle;
    write_run(MASTER, 1'b1);
    wait_cycles(int'(delay));
    check(words[MASTER].size() == 0, "pair: master sent a word before the slave was armed");
    w_slave = cycle;
    write_run(SLAVE, 1'b1);
    prepare_cycle = max_of(w_master, w_slave) + 3;
  endtask

  task automatic test_pair_run();
    longint prepare_cycle;
    start_pair(200, 400, 50, 2, prepare_cycle);
    wait_cycles(3);
    wait_idle(MASTER);
    wait_idle(SLAVE);
    check_run(prepare_cycle, 0, 50, 2, -1, -1, 1'b1, 1'b1);
    $display("pair: %0d starts on the master, %0d on the slave", starts[MASTER].size(),
             starts[SLAVE].size());
    finish_group("pair: RUN on the master first, ready wait, starts in one cycle, stop together");
  endtask

  // Every start reaches the ports in both instances or is clamped in time
  function automatic void check_aperture(string what);
    for (int n = 0; n < starts[MASTER].size(); n++) begin
      bit in_slave = 1'b0;
      for (int m = 0; m < starts[SLAVE].size(); m++) begin
        if (starts[SLAVE][m] == starts[MASTER][n]) in_slave = 1'b1;
      end
      if (!in_slave) begin
        check(clamp_rises[MASTER].size() > 0 && clamp_rises[MASTER][0] <= starts[MASTER][n] + 2,
              $sformatf("%s: master start at %0d alone and not clamped", what, starts[MASTER][n]));
      end
    end
    for (int n = 0; n < starts[SLAVE].size(); n++) begin
      bit in_master = 1'b0;
      for (int m = 0; m < starts[MASTER].size(); m++) begin
        if (starts[MASTER][m] == starts[SLAVE][n]) in_master = 1'b1;
      end
      if (!in_master) begin
        check(clamp_rises[SLAVE].size() > 0 && clamp_rises[SLAVE][0] <= starts[SLAVE][n] + 2,
              $sformatf("%s: slave start at %0d alone and not clamped", what, starts[SLAVE][n]));
      end
    end
    check(
        clamp_rises[MASTER].size() == 1 && clamp_rises[SLAVE].size() == 1
          && clamp_rises[MASTER][0] == clamp_rises[SLAVE][0],
        $sformatf("%s: clamps not in one cycle", what));
  endfunction

  task automatic test_pair_halts();
    longint prepare_cycle;
    longint t_k;
    longint h;
    string  what;
    for (int kind = 0; kind < 5; kind++) begin
      start_pair(80, 10, 40, 0, prepare_cycle);
      while (words[MASTER].size() < 4) @(negedge clk);
      t_k = words[MASTER][$].cycle + 4 + 512;
      case (kind)
        0: begin
          what = "abort on the slave after the start word";
          wait_until(t_k - 5);
          write_abort(SLAVE);
        end
        1: begin
          what = "abort on the master at the decision";
          wait_until(t_k - 6);
          write_abort(MASTER);
        end
        2: begin
          what = "RUN cleared on the active slave";
          wait_until(t_k - 200);
          write_run(SLAVE, 1'b0);
        end
        4: begin
          what = "abort on the slave before the start word";
          wait_until(t_k - 6);
          write_abort(SLAVE);
        end
        default: begin
          what = "slave reset alone";
          wait_until(t_k - 100);
          reset_one[SLAVE] = 1'b1;
          wait_cycles(3);
          reset_one[SLAVE] = 1'b0;
        end
      endcase
      wait_cycles(10);
      if (kind == 3) begin
        check(halts[MASTER].size() == 1 && halts[MASTER][0].cause == FLAG_HALT_IN,
              "slave reset: master did not halt through halt_in");
        check(halt_rises[MASTER].size() == 1, "slave reset: master halt_out did not rise");
      end else begin
        int first = kind == 1 ? MASTER : SLAVE;
        int other = kind == 1 ? SLAVE : MASTER;
        check(halts[first].size() == 1 && halts[first][0].cause == FLAG_ABORT, $sformatf(
              "%s: no abort halt", what));
        if (halts[first].size() == 1) begin
          h = halts[first][0].cycle;
          check(
              halts[other].size() == 1 && halts[other][0].cycle == h + 2
                && halts[other][0].cause == FLAG_HALT_IN,
              $sformatf("%s: other instance not halted by halt_in at h + 2", what));
          check(halt_rises[first].size() == 1 && halt_rises[first][0] == h + 1, $sformatf(
                "%s: halt_out not at h + 1", what));
          if (kind == 4) begin
            bit late_word = 1'b0;
            foreach (words[MASTER][n]) begin
              if (words[MASTER][n].cycle == h + 1 && words[MASTER][n].word.command == SYNC_START)
                late_word = 1'b1;
            end
            check(late_word, $sformatf("%s: no start word on the link at h + 1", what));
          end
        end
        check_aperture(what);
      end
      check(!status[MASTER].running && !status[SLAVE].running, $sformatf("%s: still running", what
            ));
    end
    finish_group(
        "pair halts: abort on either, late start word ignored, RUN cleared on the slave, slave reset, clamps aligned");
  endtask

  // Every start shown by one instance is shown by the others, and every clamp is in one cycle
  function automatic void check_aligned(string what, int count);
    for (int i = 0; i < count; i++) begin
      check(clamp_rises[i].size() == 1 && clamp_rises[i][0] == clamp_rises[0][0], $sformatf(
            "%s: instance %0d clamps at %0d, instance 0 at %0d",
            what,
            i,
            clamp_rises[i].size() > 0 ? clamp_rises[i][0] : -1,
            clamp_rises[0].size() > 0 ? clamp_rises[0][0] : -1
            ));
      foreach (starts[i][n]) begin
        bit everywhere = 1'b1;
        for (int other = 0; other < count; other++) begin
          bit found = 1'b0;
          foreach (starts[other][m]) if (starts[other][m] == starts[i][n]) found = 1'b1;
          if (!found) everywhere = 1'b0;
        end
        if (!everywhere) begin
          check(clamp_rises[i].size() > 0 && clamp_rises[i][0] <= starts[i][n] + 2, $sformatf(
                "%s: instance %0d shows the start at %0d alone", what, i, starts[i][n]));
        end
      end
    end
  endfunction

  // Start of event k in an instance: the master sent the word and the instance had not halted
  function automatic void check_start_k(string what, int count, longint t_k, longint halt_at[]);
    for (int i = 0; i < count; i++) begin
      bit expected = halt_at[MASTER] > t_k - 5 && halt_at[i] > t_k - 3;
      bit seen = 1'b0;
      foreach (starts[i][n]) if (starts[i][n] == t_k - 3) seen = 1'b1;
      check(seen == expected, $sformatf(
            "%s: instance %0d %s event k at T_k - 3", what, i, seen ? "started" : "did not start"));
    end
  endfunction

  // Halt record of one instance: its cycle and cause
  function automatic void check_halt_at(string what, int inst, longint h, int cause);
    check(halts[inst].size() == 1 && halts[inst][0].cycle == h && halts[inst][0].cause == cause,
          $sformatf(
          "%s: instance %0d halted %0d times, first at %0d cause %0d, expected %0d cause %0d",
          what,
          inst,
          halts[inst].size(),
          halts[inst].size() > 0 ? halts[inst][0].cycle : -1,
          halts[inst].size() > 0 ? halts[inst][0].cause : -1,
          h,
          cause
          ));
  endfunction

  // Aborts on the master and the slave one cycle apart, in both orders, around T_k
  task automatic test_close_aborts();
    longint prepare_cycle;
    longint t_k;
    longint h;
    longint halt_at[];
    string what;
    halt_at = new[2];
    for (int order = 0; order < 2; order++) begin
      int first = order == 0 ? MASTER : SLAVE;
      int second = order == 0 ? SLAVE : MASTER;
      for (int offset = -7; offset <= -2; offset++) begin
        what = $sformatf(
            "abort halting the %s at T_k %0d, the %s one cycle later",
            first == MASTER ? "master" : "slave",
            offset + 1,
            second == MASTER ? "master" : "slave"
        );
        start_pair(80, 10, 40, 0, prepare_cycle);
        while (words[MASTER].size() < 4) @(negedge clk);
        t_k = words[MASTER][$].cycle + 4 + 512;
        wait_until(t_k + offset);
        write_abort(first);
        @(negedge clk);
        write_abort(second);
        wait_cycles(12);
        h = t_k + offset + 1;
        check_halt_at(what, first, h, FLAG_ABORT);
        check_halt_at(what, second, h + 1, FLAG_ABORT);
        check(clamp_rises[first].size() == 1 && clamp_rises[first][0] == h + 2, $sformatf(
              "%s: clamp not from h + 3 at the ports", what));
        halt_at[first]  = h;
        halt_at[second] = h + 1;
        check_start_k(what, 2, t_k, halt_at);
        check_aligned(what, 2);
        check(!status[MASTER].running && !status[SLAVE].running, $sformatf("%s: still running", what
              ));
      end
    end
    finish_group("aborts one cycle apart on master and slave, both orders: clamps aligned");
  endtask

  // RUN cleared on two active slaves one cycle apart around T_k
  task automatic test_close_slave_clears();
    longint w_master;
    longint t_k;
    longint h;
    longint halt_at  [];
    string  what;
    halt_at = new[3];
    for (int order = 0; order < 2; order++) begin
      int first = order == 0 ? SLAVE : SLAVE2;
      int second = order == 0 ? SLAVE2 : SLAVE;
      for (int offset = -7; offset <= -2; offset++) begin
        what = $sformatf(
            "RUN clear halting slave %0d at T_k %0d, slave %0d one cycle later",
            first,
            offset + 1,
            second
        );
        reset_all();
        pair = 1'b1;
        trio = 1'b1;
        calc_latency[SLAVE] = 80;
        calc_latency[SLAVE2] = 90;
        regs_page[MASTER] = 0;
        regs_frame_first[MASTER] = 40;
        regs_frames[MASTER] = 0;
        w_master = cycle;
        write_run(MASTER, 1'b1);
        wait_cycles(10);
        write_run(SLAVE, 1'b1);
        write_run(SLAVE2, 1'b1);
        while (words[MASTER].size() < 4) @(negedge clk);
        t_k = words[MASTER][$].cycle + 4 + 512;
        wait_until(t_k + offset);
        write_run(first, 1'b0);
        @(negedge clk);
        write_run(second, 1'b0);
        wait_cycles(12);
        h = t_k + offset + 1;
        check_halt_at(what, first, h, FLAG_ABORT);
        check_halt_at(what, second, h + 1, FLAG_ABORT);
        check_halt_at(what, MASTER, h + 2, FLAG_HALT_IN);
        check(clamp_rises[first].size() == 1 && clamp_rises[first][0] == h + 2, $sformatf(
              "%s: clamp not from h + 3 at the ports", what));
        halt_at[first]  = h;
        halt_at[second] = h + 1;
        halt_at[MASTER] = h + 2;
        check_start_k(what, 3, t_k, halt_at);
        check_aligned(what, 3);
        for (int i = 0; i < 3; i++) begin
          check(!status[i].running, $sformatf("%s: instance %0d still running", what, i));
        end
      end
    end
    finish_group("RUN cleared on two slaves one cycle apart, both orders: clamps aligned");
  endtask

  // RUN cleared on the armed slave around the master's first prepare word at P
  task automatic test_prepare_meets_clear();
    longint prepare_cycle;
    string  what;
    for (int offset = -1; offset <= 2; offset++) begin
      longint h;
      what = $sformatf("RUN clear reaching the slave at P %0d", offset);
      start_pair(80, 10, 40, 0, prepare_cycle);
      wait_until(prepare_cycle + offset - 1);
      write_run(SLAVE, 1'b0);
      wait_cycles(30);
      check(
          words[MASTER].size() == 1 && words[MASTER][0].cycle == prepare_cycle
            && words[MASTER][0].word.command == SYNC_PREPARE,
          $sformatf("%s: not the prepare word alone at P", what));
      h = offset <= 1 ? prepare_cycle + 1 : prepare_cycle + 2;
      check_halt_at(what, SLAVE, h, offset <= 1 ? FLAG_SYNC : FLAG_ABORT);
      check_halt_at(what, MASTER, h + 2, FLAG_HALT_IN);
      check(starts[MASTER].size() == 0 && starts[SLAVE].size() == 0, $sformatf(
            "%s: an event started", what));
      check(!status[MASTER].running && !status[SLAVE].running, $sformatf("%s: still running", what
            ));
    end
    finish_group("RUN cleared on an armed slave at the first prepare word: the word halts it");
  endtask

  // RUN cleared on the armed master when it would send the first prepare word
  task automatic test_launch_meets_clear();
    longint w_master;
    longint prepare_cycle;
    for (int late = 0; late < 2; late++) begin
      string what = late ? "RUN clear reaching the master at P" : "RUN clear reaching the master at P - 1";
      reset_all();
      pair = 1'b1;
      calc_latency[SLAVE] = 80;
      regs_page[MASTER] = 0;
      regs_frame_first[MASTER] = 10;
      regs_frames[MASTER] = 0;
      write_run(SLAVE, 1'b1);
      wait_cycles(10);
      w_master = cycle;
      write_run(MASTER, 1'b1);
      prepare_cycle = w_master + 3;
      wait_until(prepare_cycle - 2 + late);
      write_run(MASTER, 1'b0);
      if (!late) begin
        wait_cycles(60);
        check(words[MASTER].size() == 0, $sformatf("%s: a word was sent", what));
        check(!status[MASTER].running && !ctrl[MASTER].run, $sformatf("%s: master not idle", what));
        check(status[SLAVE].armed, $sformatf("%s: slave no longer armed", what));
      end else begin
        wait_idle(MASTER);
        wait_idle(SLAVE);
        check(
            words[MASTER].size() >= 3 && words[MASTER][0].cycle == prepare_cycle
              && words[MASTER][0].word.command == SYNC_PREPARE
              && words[MASTER][$].word.command == SYNC_STOP,
            $sformatf("%s: not a prepare word at P and a stop word last", what));
        check(starts[MASTER].size() >= 1 && starts[MASTER].size() == starts[SLAVE].size(),
              $sformatf(
              "%s: %0d starts on the master, %0d on the slave",
              what,
              starts[MASTER].size(),
              starts[SLAVE].size()
              ));
        check(stops[MASTER].size() == 1 && stops[SLAVE].size() == 1, $sformatf(
              "%s: no stop on both", what));
      end
      check(halts[MASTER].size() == 0 && halts[SLAVE].size() == 0, $sformatf("%s: a halt", what));
    end
    finish_group(
        "RUN cleared on an armed master at its first prepare word: no word, or a clean stop");
  endtask

  initial begin
    $display("transmit sequencer unit test, seed %0d", SEED);
    process::self().srandom(SEED);
    for (int i = 0; i < INSTANCES; i++) begin
      wave_len[i]         = '0;
      wave_len[i][0]      = WAVE_LEN_W'(40);
      wave_len[i][1]      = WAVE_LEN_W'(0);
      wave_len[i][2]      = WAVE_LEN_W'(300);
      wave_len[i][3]      = WAVE_LEN_W'(65536);
      regs_page[i]        = 0;
      regs_frame_first[i] = 0;
      regs_frames[i]      = 0;
      run_write[i]        = 1'b0;
      abort_write[i]      = 1'b0;
      flip_write[i]       = 1'b0;
      clamp_prev[i]       = 1'b0;
      halt_prev[i]        = 1'b1;
      run_prev[i]         = 1'b0;
    end
    load_events();
    test_walk();
    test_wrap();
    test_stop_and_flip(1'b0);
    test_stop_and_flip(1'b1);
    test_range();
    test_overrun();
    test_busy();
    test_fault();
    test_trigger_cut();
    test_halt_in_alone();
    test_slave_words();
    test_word_after_prepare();
    test_pair_run();
    test_pair_halts();
    test_close_aborts();
    test_close_slave_clears();
    test_prepare_meets_clear();
    test_launch_meets_clear();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("sequencer unit test failed");
    $finish;
  end

endmodule
