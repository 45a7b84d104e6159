// Line sequencer unit testbench

`timescale 1ns / 1ps

module tb_kdb_line_seq;
  import kdb_pkg::*;

  localparam kdb_cfg_t CFG = KDB_CFG_PRODUCT;
  localparam int ENTRIES = CFG.line_entries;
  localparam int DRAIN = 64;
  localparam int WATCHDOG_CYCLES = 3000000;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b1;
  logic                                  sample_en = 1'b0;
  logic                                  trigger = 1'b0;
  logic           [         RING_AW-1:0] holdoff = 10'd256;
  logic                                  push = 1'b0;
  kdb_desc_t                             desc = '0;
  logic                                  flush = 1'b0;
  logic           [                 1:0] queue_count;
  kdb_use_t                              table_use;
  kdb_setup_req_t                        setup_req;
  kdb_setup_rsp_t                        setup_rsp = '0;
  logic                                  sample_we;
  logic           [         RING_AW-1:0] sample_addr;
  kdb_period_t                           period;
  kdb_line_t      [CFG.line_entries-1:0] line_tab;
  kdb_evt_t                              evt;

  always #1.25 clk = ~clk;

  kdb_line_seq #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_en_i  (sample_en),
      .trigger_i    (trigger),
      .holdoff_i    (holdoff),
      .push_i       (push),
      .desc_i       (desc),
      .flush_i      (flush),
      .queue_count_o(queue_count),
      .table_use_o  (table_use),
      .setup_req_o  (setup_req),
      .setup_rsp_i  (setup_rsp),
      .sample_we_o  (sample_we),
      .sample_addr_o(sample_addr),
      .period_o     (period),
      .line_tab_o   (line_tab),
      .evt_o        (evt)
  );

  // Setup stub: a new request abandons the running one
  int   setup_latency = 100;
  int   setup_count;
  int   setup_left;
  logic setup_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_rsp   <= '0;
      setup_left  <= -1;
      setup_count <= 0;
    end else begin
      setup_rsp <= '0;
      if (setup_req.valid) begin
        setup_left  <= setup_latency;
        setup_sel   <= setup_req.set_sel;
        setup_count <= setup_count + 1;
      end else if (setup_left == 0) begin
        setup_rsp  <= '{done: 1'b1, set_sel: setup_sel, cycles: 16'(setup_latency)};
        setup_left <= -1;
      end else if (setup_left > 0) begin
        setup_left <= setup_left - 1;
      end
    end
  end

  // Reference model of the line timeline, written from the interface specification
  typedef struct {
    int id;
    int base;
    int depth;
    int count;
    bit closed;
    int own_end;
    bit drop;
    bit mark;
    bit done;
    int stamp;
    int set;
    bit ready;
    bit win;
    bit fir;
  } line_m;

  line_m                     lines               [$];
  kdb_desc_t                 queue_m             [$];
  int                        samples;
  int                        gap;
  bit                        set_busy            [2];
  int                        waiting;

  // Expectations for the next edge
  kdb_period_t               exp_period;
  logic                      exp_we;
  logic        [RING_AW-1:0] exp_addr;
  kdb_evt_t                  exp_evt;
  int                        exp_queue;
  kdb_use_t                  use_d1;
  kdb_use_t                  use_d2;
  int                        errors;
  int                        mismatches;

  // Statistics for directed checks
  int                        outputs;
  int                        drop_turns;
  int                        gaps_in_output;
  int                        last_out_sample;
  bit                        check_enable = 1'b0;

  function automatic void fail(input string what);
    errors++;
    mismatches++;
    if (mismatches <= 20) $display("  mismatch at %0t: %s", $time, what);
  endfunction

  function automatic kdb_use_t model_use();
    kdb_use_t value = '0;
    value.lines = 4'(lines.size());
    value.any   = queue_m.size() != 0 || lines.size() != 0;
    foreach (queue_m[q]) begin
      value.win_bank[queue_m[q].win_bank] = 1'b1;
      value.fir_bank[queue_m[q].fir_bank] = 1'b1;
    end
    foreach (lines[i]) begin
      value.win_bank[lines[i].win] = 1'b1;
      value.fir_bank[lines[i].fir] = 1'b1;
    end
    return value;
  endfunction

  function automatic void release_set(inout line_m line);
    if (line.set >= 0) set_busy[line.set] = 1'b0;
    line.set = -1;
  endfunction

  function automatic void model_reset();
    lines.delete();
    queue_m.delete();
    samples = 0;
    gap = MIN_PERIOD;
    set_busy[0] = 1'b0;
    set_busy[1] = 1'b0;
    exp_period = '0;
    exp_we = 1'b0;
    exp_addr = '0;
    exp_evt = '0;
    exp_queue = 0;
    use_d1 = '0;
    use_d2 = '0;
    waiting = 0;
  endfunction

  // Compare the outputs of the last edge, then advance the model by this cycle's inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else if (check_enable) begin
      compare();
      step();
    end
  end

  task automatic compare();
    if (sample_we !== exp_we || (exp_we && sample_addr !== exp_addr)) begin
      fail($sformatf(
           "sample write %0b at %0d, expected %0b at %0d", sample_we, sample_addr, exp_we, exp_addr
           ));
    end
    if (evt !== exp_evt) fail($sformatf("events %h, expected %h", evt, exp_evt));
    if (int'(queue_count) != exp_queue) begin
      fail($sformatf("queue count %0d, expected %0d", queue_count, exp_queue));
    end
    if (table_use !== use_d2) fail($sformatf("table use %h, expected %h", table_use, use_d2));
    if (period.start !== exp_period.start) fail("period start");
    if (period.start && exp_period.start) begin
      if (period.tag.valid !== exp_period.tag.valid) begin
        fail($sformatf(
             "tag valid %0b, expected %0b (line %0d n %0d)",
             period.tag.valid,
             exp_period.tag.valid,
             exp_period.tag.line_id,
             exp_period.tag.n
             ));
      end else if (exp_period.tag.valid) begin
        if (period.tag.first !== exp_period.tag.first || period.tag.last !== exp_period.tag.last
            || period.tag.drop !== exp_period.tag.drop || period.tag.mark !== exp_period.tag.mark
            || period.tag.line_id !== exp_period.tag.line_id || period.tag.n !== exp_period.tag.n) begin
          fail($sformatf(
               "tag f%0b l%0b d%0b m%0b id %0d n %0d, expected f%0b l%0b d%0b m%0b id %0d n %0d",
               period.tag.first,
               period.tag.last,
               period.tag.drop,
               period.tag.mark,
               period.tag.line_id,
               period.tag.n,
               exp_period.tag.first,
               exp_period.tag.last,
               exp_period.tag.drop,
               exp_period.tag.mark,
               exp_period.tag.line_id,
               exp_period.tag.n
               ));
        end
        if (period.m !== exp_period.m || period.line_base !== exp_period.line_base
            || period.own_open !== exp_period.own_open
            || (!exp_period.own_open && period.own_end !== exp_period.own_end)) begin
          fail($sformatf(
               "m %0d base %0d open %0b end %0d, expected m %0d base %0d open %0b end %0d",
               period.m,
               period.line_base,
               period.own_open,
               period.own_end,
               exp_period.m,
               exp_period.line_base,
               exp_period.own_open,
               exp_period.own_end
               ));
        end
        if (line_tab[period.tag.entry].line_id !== period.tag.line_id) begin
          fail("line table entry does not hold the line of the tag");
        end
      end
    end
  endtask

  task automatic step();
    bit accept;
    bit reject;
    bit free_due;
    int run;
    int length;
    line_m line;

    exp_period = '0;
    exp_evt = '0;

    // Setup requests and completions
    if (setup_req.valid) begin
      int target = -1;
      foreach (lines[i]) begin
        if (target < 0 && lines[i].set < 0 && !lines[i].drop && !lines[i].done) target = i;
      end
      if (target < 0) begin
        fail("setup request with no line waiting for a set");
      end else begin
        if (int'(setup_req.desc.line_id) != lines[target].id) begin
          fail($sformatf(
               "setup request for line %0d, expected line %0d",
               setup_req.desc.line_id,
               lines[target].id
               ));
        end
        if (set_busy[setup_req.set_sel]) fail("setup request names a busy set");
        set_busy[setup_req.set_sel] = 1'b1;
        lines[target].set = setup_req.set_sel;
        lines[target].ready = 1'b0;
      end
    end
    if (setup_rsp.done && !setup_req.valid) begin
      foreach (lines[i]) begin
        if (lines[i].set == int'(setup_rsp.set_sel)) lines[i].ready = 1'b1;
      end
    end

    // A line waiting for a set must get one soon after a set is free
    waiting = 0;
    foreach (lines[i]) begin
      if (lines[i].set < 0 && !lines[i].drop && !lines[i].done && !(set_busy[0] && set_busy[1])) begin
        waiting = 1;
      end
    end

    accept = sample_en && gap >= MIN_PERIOD;
    reject = sample_en && !accept;
    if (accept) gap = 1;
    else if (gap < MIN_PERIOD) gap++;

    free_due = lines.size() != 0 && lines[0].done && samples - lines[0].stamp > DRAIN;

    // Trigger: close the running line, then commit
    if (trigger) begin
      run = lines.size() - 1;
      if (run >= 0 && !lines[run].closed) begin
        int acquired = samples - lines[run].base;
        lines[run].closed  = 1'b1;
        lines[run].own_end = acquired;
        if (acquired < lines[run].depth) begin
          exp_evt.flag[FLAG_ABORT] = 1'b1;
          exp_evt.line_aborted = 1'b1;
          if (acquired >= DEPTH_MIN) begin
            lines[run].count = acquired;
            lines[run].mark  = 1'b1;
          end else if (acquired > 0) begin
            lines[run].drop = 1'b1;
            release_set(lines[run]);
          end else begin
            release_set(lines[run]);
            lines.delete(run);
          end
        end
      end
      if (queue_m.size() != 0 && lines.size() < ENTRIES) begin
        line = '{
            id: int'(queue_m[0].line_id),
            base: samples,
            depth: int'(queue_m[0].depth),
            count: int'(queue_m[0].depth),
            closed: 0,
            own_end: 0,
            drop: 0,
            mark: 0,
            done: 0,
            stamp: 0,
            set: -1,
            ready: 0,
            win: queue_m[0].win_bank,
            fir: queue_m[0].fir_bank
        };
        lines.push_back(line);
        void'(queue_m.pop_front());
      end else begin
        exp_evt.trig_ignored = 1'b1;
        if (queue_m.size() == 0) exp_evt.flag[FLAG_TRIG_EMPTY] = 1'b1;
        else exp_evt.flag[FLAG_TRIG_FULL] = 1'b1;
      end
    end

    // Push after the commit, flush last
    if (push) begin
      if (queue_m.size() >= 2) fail("testbench pushed into a full queue");
      queue_m.push_back(desc);
    end
    if (flush) queue_m.delete();

    // Period of an accepted enable
    if (accept) begin
      int head = -1;
      exp_we = 1'b1;
      exp_addr = RING_AW'(samples);
      exp_period.start = 1'b1;
      foreach (lines[i]) if (head < 0 && !lines[i].done) head = i;
      if (head >= 0) begin
        int m = samples - lines[head].base;
        int n = m - int'(holdoff);
        bit turn = 1'b0;
        bit out = 1'b0;
        bit last = 1'b0;
        if (n == 0 && (lines[head].drop || !(lines[head].set >= 0 && lines[head].ready))) begin
          turn = 1'b1;
          if (!lines[head].drop) exp_evt.flag[FLAG_SETUP_LATE] = 1'b1;
        end else if (!lines[head].drop && n >= 0 && n < lines[head].count) begin
          out  = 1'b1;
          last = n == lines[head].count - 1;
        end
        if (turn || out) begin
          exp_period.tag.valid = 1'b1;
          exp_period.tag.first = n == 0;
          exp_period.tag.last = turn || last;
          exp_period.tag.drop = turn;
          exp_period.tag.mark = lines[head].mark || turn;
          exp_period.tag.line_id = LINE_ID_W'(lines[head].id);
          exp_period.tag.n = IDX_W'(n);
          exp_period.m = LSAMPLE_W'(m);
          exp_period.line_base = RING_AW'(lines[head].base);
          exp_period.own_open = !lines[head].closed;
          exp_period.own_end = LSAMPLE_W'(lines[head].own_end);
          if (turn) drop_turns++;
          else outputs++;
          if (out && n == 0 && last_out_sample >= 0 && samples != last_out_sample + 1) begin
            gaps_in_output++;
          end
          if (out) last_out_sample = samples;
        end
        if (turn || last) begin
          lines[head].done  = 1'b1;
          lines[head].stamp = samples;
          release_set(lines[head]);
          if (!turn) exp_evt.line_done = 1'b1;
        end
      end
      samples++;
    end else begin
      exp_we = 1'b0;
    end

    if (reject) begin
      exp_evt.flag[FLAG_SPACING] = 1'b1;
      foreach (lines[i]) if (!lines[i].done) lines[i].mark = 1'b1;
    end

    if (free_due) lines.delete(0);

    exp_queue = queue_m.size();
    use_d2 = use_d1;
    use_d1 = model_use();
  endtask

  // Progress of setup requests
  int waiting_cycles;

  always @(posedge clk) begin
    if (!rst_n || !check_enable || !waiting) waiting_cycles <= 0;
    else waiting_cycles <= waiting_cycles + 1;
    if (waiting_cycles > 6) begin
      fail("a line waited for a free context set");
      waiting_cycles <= 0;
    end
  end

  // Stimulus
  int next_id;

  task automatic cycle(input bit en = 0, input bit trig = 0, input bit push_now = 0,
                       input bit flush_now = 0);
    sample_en = en;
    trigger = trig;
    push = push_now;
    flush = flush_now;
    @(negedge clk);
    sample_en = 1'b0;
    trigger = 1'b0;
    push = 1'b0;
    flush = 1'b0;
  endtask

  task automatic set_desc(input int depth, input bit win = 0, input bit fir = 0);
    desc = '0;
    desc.line_id = LINE_ID_W'(next_id);
    desc.depth = DEPTH_W'(depth);
    desc.beams = 3'd4;
    desc.win_bank = win;
    desc.fir_bank = fir;
    desc.decim = 5'd4;
    desc.nco_inc = 32'(next_id * 32'h0101_0101);
    next_id++;
  endtask

  task automatic push_line(input int depth, input bit win = 0, input bit fir = 0);
    set_desc(depth, win, fir);
    cycle(0, 0, 1, 0);
  endtask

  // Periods of k cycles, trigger in the enable cycle of the first one when asked
  task automatic periods(input int count, input int k, input bit trig_first = 0);
    for (int p = 0; p < count; p++) begin
      cycle(1, trig_first && p == 0);
      repeat (k - 1) cycle();
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  int passed = 0;
  int failed = 0;
  string test_name;

  task automatic begin_test(input string name, input int hold = 256);
    check_enable = 1'b0;
    holdoff = RING_AW'(hold);
    setup_latency = 100;
    reset_dut();
    check_enable = 1'b1;
    test_name = name;
    errors = 0;
    mismatches = 0;
    outputs = 0;
    drop_turns = 0;
    gaps_in_output = 0;
    last_out_sample = -1;
    $display("test %s", name);
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("  FAIL %s: %s", test_name, what);
    end
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("  pass %s (%0d outputs, %0d drop turns)", test_name, outputs, drop_turns);
    end else begin
      failed++;
      $display("  FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // Flag pulses seen in a test
  int flag_seen[FLAGS];
  int done_seen;
  int ignored_seen;

  always @(posedge clk) begin
    if (!check_enable) begin
      foreach (flag_seen[f]) flag_seen[f] <= 0;
      done_seen <= 0;
      ignored_seen <= 0;
    end else begin
      foreach (flag_seen[f]) if (evt.flag[f]) flag_seen[f] <= flag_seen[f] + 1;
      if (evt.line_done) done_seen <= done_seen + 1;
      if (evt.trig_ignored) ignored_seen <= ignored_seen + 1;
    end
  end

  int seed;

  initial begin
    next_id = 1;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("line sequencer unit test, seed %0d", seed);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);

    begin_test("back_to_back");
    push_line(256);
    push_line(256);
    periods(1, 8, 1);
    periods(255, 8);
    periods(1, 8, 1);
    push_line(256);
    periods(255, 8);
    periods(1, 8, 1);
    periods(256 + 256 + DRAIN + 4, 8);
    expect_true(outputs == 768, $sformatf("%0d outputs, expected 768", outputs));
    expect_true(gaps_in_output == 0, "gap between back-to-back lines");
    expect_true(done_seen == 3, "three lines done");
    expect_true(table_use.any == 1'b0, "table in use after the drain");
    end_test();

    begin_test("truncate_at_300");
    push_line(1024);
    push_line(512);
    periods(1, 9, 1);
    periods(299, 9);
    periods(1, 9, 1);
    periods(512 + 256 + 8, 9);
    expect_true(outputs == 300 + 512, $sformatf("%0d outputs, expected 812", outputs));
    expect_true(flag_seen[FLAG_ABORT] == 1, "abort flag");
    end_test();

    begin_test("drop_at_20");
    push_line(512);
    push_line(512);
    periods(1, 8, 1);
    periods(19, 8);
    periods(1, 8, 1);
    periods(512 + 300, 8);
    expect_true(drop_turns == 1 && outputs == 512, "one drop turn and one full line");
    expect_true(flag_seen[FLAG_SETUP_LATE] == 0, "new line setup late after a drop");
    end_test();

    begin_test("retrigger_20_and_300");
    push_line(1024);
    push_line(1024);
    periods(1, 8, 1);
    periods(19, 8);
    periods(1, 8, 1);
    push_line(600);
    periods(299, 8);
    periods(1, 8, 1);
    periods(600 + 300, 8);
    expect_true(drop_turns == 1 && outputs == 300 + 600, "drop, truncation and a full line");
    end_test();

    begin_test("trigger_empty_queue");
    push_line(512);
    periods(1, 8, 1);
    periods(399, 8);
    periods(1, 8, 1);
    periods(500, 8);
    expect_true(outputs == 400, "running line truncated to 400 by a trigger with an empty queue");
    expect_true(flag_seen[FLAG_TRIG_EMPTY] == 1 && ignored_seen == 1, "trig_empty counted");
    push_line(256);
    periods(1, 8, 1);
    periods(255, 8);
    periods(1, 8, 1);
    periods(400, 8);
    expect_true(flag_seen[FLAG_ABORT] == 1, "trigger at the depth is no abort");
    end_test();

    begin_test("table_full", 1014);
    for (int t = 0; t < 10; t++) begin
      if (queue_count < 2) push_line(256, t[0], t[1]);
      if (queue_count < 2) push_line(256, t[0], t[1]);
      periods(1, 8, 1);
      periods(19, 8);
    end
    expect_true(flag_seen[FLAG_TRIG_FULL] >= 1, "trig_full with eight lines in the table");
    expect_true(queue_count != 0, "descriptor stays queued on a full table");
    periods(1014 + 600, 8);
    expect_true(table_use.any == (queue_count != 0), "table drained");
    end_test();

    begin_test("requests_that_meet");
    // push and trigger with an empty queue: nothing to commit, the push lands
    set_desc(256);
    cycle(0, 1, 1, 0);
    cycle();
    expect_true(queue_count == 1, "push beside a trigger with an empty queue");
    // push and trigger with one queued: the old head commits
    set_desc(256);
    cycle(1, 1, 1, 0);
    periods(1, 8);
    periods(300, 8);
    push_line(256);
    // flush and trigger: the head commits, the rest is discarded
    cycle(1, 1, 0, 1);
    cycle();
    expect_true(queue_count == 0, "flush after a commit");
    periods(700, 8);
    // two triggers with no enable between them
    push_line(300);
    push_line(300);
    cycle(0, 1);
    cycle(0, 1);
    periods(700, 8);
    expect_true(outputs == 256 + 256 + 300, $sformatf("%0d outputs", outputs));
    end_test();

    begin_test("spacing");
    push_line(256);
    periods(1, 8, 1);
    periods(20, 8);
    cycle(1);
    repeat (4) cycle();
    cycle(1);
    repeat (7) cycle();
    periods(600, 8);
    expect_true(flag_seen[FLAG_SPACING] == 1, "one spacing error");
    expect_true(outputs == 256, "line still delivered");
    end_test();

    begin_test("k_changes");
    push_line(256);
    push_line(256);
    periods(1, 8, 1);
    periods(255, 8);
    periods(1, 13, 1);
    push_line(256);
    periods(255, 13);
    periods(1, 20, 1);
    periods(255 + 256 + 80, 20);
    expect_true(outputs == 768 && gaps_in_output == 0, "three lines at k 8, 13 and 20");
    end_test();

    begin_test("setup_late");
    setup_latency = 3000;
    push_line(256);
    periods(1, 8, 1);
    periods(400, 8);
    expect_true(flag_seen[FLAG_SETUP_LATE] == 1 && drop_turns == 1, "late setup drops the line");
    setup_latency = 100;
    push_line(256);
    periods(1, 8, 1);
    periods(600, 8);
    expect_true(outputs == 256, "next line delivered");
    end_test();

    begin_test("reset_mid_traffic");
    push_line(512);
    push_line(512);
    periods(1, 8, 1);
    periods(300, 8);
    periods(1, 8, 1);
    periods(100, 8);
    check_enable = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    cycle(1, 1, 0, 0);
    rst_n = 1'b1;
    check_enable = 1'b1;
    // first cycle after reset: enable, trigger and push together
    set_desc(256);
    cycle(1, 1, 1, 0);
    repeat (7) cycle();
    periods(1, 8, 1);
    periods(600, 8);
    expect_true(flag_seen[FLAG_TRIG_EMPTY] == 1, "trigger in the first cycle sees an empty queue");
    expect_true(outputs == 146 + 256, "146 outputs before the reset and a full line after it");
    end_test();

    // Enables one or two cycles after a trigger, both while the table is empty
    // and while the previous line is in output. After 300 idle periods a stale
    // line base of zero would put the new line's first enables in range.
    begin_test("enable_after_trigger");
    periods(300, 8);
    push_line(512);
    push_line(512);
    cycle(0, 1);
    periods(512, 8);
    push_line(512);
    cycle(0, 1);
    periods(512, 8);
    cycle(0, 1);
    cycle();
    periods(512 + 256 + DRAIN + 8, 8);
    expect_true(outputs == 3 * 512, $sformatf("%0d outputs, expected 1536", outputs));
    expect_true(gaps_in_output == 0, "gap between back-to-back lines");
    expect_true(done_seen == 3, "three lines done");
    end_test();

    begin_test("enable_two_after_trigger");
    periods(300, 8);
    push_line(256);
    cycle(0, 1);
    cycle();
    periods(256 + 256 + DRAIN + 8, 8);
    expect_true(outputs == 256, $sformatf("%0d outputs, expected 256", outputs));
    expect_true(done_seen == 1, "line done");
    end_test();

    begin_test("random");
    for (int step_index = 0; step_index < 3000; step_index++) begin
      automatic int k = $urandom_range(8, 20);
      automatic int roll = $urandom_range(0, 999);
      setup_latency = $urandom_range(0, 99) < 3 ? 4000 : $urandom_range(20, 700);
      if (queue_count < 2 && roll < 30) begin
        push_line($urandom_range(256, 700), $urandom_range(0, 1), $urandom_range(0, 1));
      end
      if (roll >= 990) cycle(0, 0, 0, 1);
      if (roll >= 980 && roll < 985) begin
        cycle(1);
        repeat ($urandom_range(1, 6)) cycle();
      end
      cycle(1, roll >= 40 && roll < 44);
      cycle(0, roll >= 52 && roll < 54);
      repeat (k - 2) cycle();
    end
    periods(2000, 8);
    expect_true(table_use.any == (queue_count != 0), "table drained after random traffic");
    end_test();

    check_enable = 1'b0;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "line sequencer unit test failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "line sequencer unit test timed out");
  end

endmodule
