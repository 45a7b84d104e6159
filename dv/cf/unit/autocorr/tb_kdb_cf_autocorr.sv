// Autocorrelation unit testbench

module tb_kdb_cf_autocorr;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int RANDOM_LINES = 60;

  localparam kdb_cf_cfg_t CFG = KDB_CF_CFG;
  localparam int LATENCY = 12;
  localparam int TAIL_SPACING = 2;
  localparam int Y_MAX = 2 ** (Y_W - 1) - 1;
  localparam int Y_MIN = -(2 ** (Y_W - 1));
  localparam int CASE_LIMIT = 400_000;
  localparam int IDLE_CYCLES = 4 * LATENCY;
  localparam int WATCHDOG = 3_000_000;

  // One output the unit owes
  typedef struct {
    longint      r0;
    longint      re;
    longint      im;
    int          count;
    kdb_cf_tag_t tag;
    int          cycle;
  } corr_exp_t;

  logic         clk;
  logic         rst_n;
  kdb_cf_y_t    y;
  kdb_cf_corr_t corr;
  logic         busy;

  int           cycle = 0;
  int           passed = 0;
  int           failed = 0;
  int           errors = 0;
  int           outputs_seen = 0;
  int           tail_outputs = 0;
  bit           checking = 1'b0;
  bit           abort_send = 1'b0;

  // Reference state of the line being received
  longint       gate_r0[$];
  longint       gate_re[$];
  longint       gate_im[$];
  kdb_cf_tag_t  gate_tag[$];
  longint       row_r0;
  longint       row_re;
  longint       row_im;
  longint       prev_i;
  longint       prev_q;
  corr_exp_t    owed[$];

  kdb_cf_autocorr #(
      .CFG   (CFG),
      .y_t   (kdb_cf_y_t),
      .corr_t(kdb_cf_corr_t)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .y_i   (y),
      .corr_o(corr),
      .busy_o(busy)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  function automatic void mismatch(string text);
    errors++;
    if (errors <= 20) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  // Window sum of gate g over the gates received so far
  function automatic corr_exp_t window_sum(int g, int window, int last, int when);
    corr_exp_t item;
    int low = g - (window - 1) / 2;
    int high = g + window / 2;
    if (low < 0) low = 0;
    if (high > last) high = last;
    item.r0 = 0;
    item.re = 0;
    item.im = 0;
    for (int k = low; k <= high; k++) begin
      item.r0 += gate_r0[k];
      item.re += gate_re[k];
      item.im += gate_im[k];
    end
    item.count = high - low + 1;
    item.tag = gate_tag[g];
    item.cycle = when;
    return item;
  endfunction

  // Follow the rows the unit takes, and owe its outputs
  task automatic take_row();
    longint a = longint'(y.y_i);
    longint b = longint'(y.y_q);
    int k;
    int window;
    int tail;
    if (y.row_first) begin
      row_r0 = 0;
      row_re = 0;
      row_im = 0;
    end else begin
      row_re += a * prev_i + b * prev_q;
      row_im += b * prev_i - a * prev_q;
    end
    row_r0 += a * a + b * b;
    prev_i = a;
    prev_q = b;
    if (!y.row_last) return;
    if (y.tag.line_first) begin
      gate_r0.delete();
      gate_re.delete();
      gate_im.delete();
      gate_tag.delete();
    end
    gate_r0.push_back(row_r0);
    gate_re.push_back(row_re);
    gate_im.push_back(row_im);
    gate_tag.push_back(y.tag);
    k = gate_r0.size() - 1;
    window = int'(gate_tag[0].window);
    tail = window / 2;
    if (k >= tail) owed.push_back(window_sum(k - tail, window, k, cycle + LATENCY));
    if (y.tag.line_last) begin
      for (int i = 1; i <= tail; i++) begin
        if (k - tail + i >= 0) begin
          owed.push_back(window_sum(k - tail + i, window, k, cycle + LATENCY + TAIL_SPACING * i));
          tail_outputs++;
        end
      end
    end
  endtask

  task automatic check_corr();
    corr_exp_t item;
    outputs_seen++;
    if (owed.size() == 0) begin
      mismatch("output with none owed");
      return;
    end
    item = owed.pop_front();
    if (cycle != item.cycle) mismatch($sformatf("output at cycle %0d, expected %0d", cycle, item.cycle));
    if (corr.r0 != R_W'(item.r0) || corr.r1_re != R_W'(item.re) || corr.r1_im != R_W'(item.im)) begin
      mismatch($sformatf("slot %0d: R0 %0d R1 (%0d, %0d), expected %0d (%0d, %0d)", item.tag.slot,
                         corr.r0, corr.r1_re, corr.r1_im, item.r0, item.re, item.im));
    end
    if (int'(corr.count) != item.count) begin
      mismatch($sformatf("count %0d, expected %0d", corr.count, item.count));
    end
    if (corr.tag != item.tag) mismatch($sformatf("tag %h, expected %h", corr.tag, item.tag));
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (corr.valid) mismatch("output in reset");
    end else if (checking) begin
      if (y.valid) take_row();
      if (corr.valid) check_corr();
      if (owed.size() != 0 && cycle > owed[0].cycle) begin
        mismatch($sformatf("output owed at cycle %0d missing", owed[0].cycle));
        void'(owed.pop_front());
      end
    end
  end

  function automatic int random_y(int kind, int index);
    case (kind)
      1: return Y_MIN;
      2: return index % 2 ? Y_MIN : Y_MAX;
      3: return $urandom_range(1, 0) ? Y_MIN : Y_MAX;
      default: return int'($signed(Y_W'($urandom)));
    endcase
  endfunction

  // Drive one cycle's input on the falling edge, away from the sampling edge
  task automatic drive(kdb_cf_y_t value);
    @(negedge clk);
    y = value;
  endtask

  // Send one line as the reader paces it: M rows in consecutive cycles every
  // N cycles, credit stalls between gates, and W/2 free gate slots at its end
  task automatic send_line(int rows, int rounds, int window, int gates, int slot, bit ens_first,
                           bit ens_last, int stall_percent, int kind);
    kdb_cf_tag_t tag;
    kdb_cf_y_t row;
    tag = '0;
    tag.slot = SLOT_W'(slot);
    tag.fault = 1'($urandom);
    tag.rows = N_W'(rows);
    tag.window = W_W'(window);
    tag.threshold = POWER_W'($urandom);
    for (int g = 0; g < gates; g++) begin
      tag.line_first = g == 0;
      tag.line_last = g == gates - 1;
      tag.ens_first = ens_first && g == 0;
      tag.ens_last = ens_last && g == gates - 1;
      for (int m = 0; m < rows; m++) begin
        if (abort_send) return;
        row = '0;
        row.valid = 1'b1;
        row.y_i = Y_W'(random_y(kind, m));
        row.y_q = Y_W'(random_y(kind, m + 1));
        row.row_first = m == 0;
        row.row_last = m == rows - 1;
        row.tag = tag;
        drive(row);
      end
      repeat (rounds - rows) drive('0);
      if ($urandom_range(99, 0) < stall_percent) repeat ($urandom_range(12, 1)) drive('0);
    end
    repeat ((window / 2) * rounds) drive('0);
  endtask

  task automatic wait_idle(string name);
    int start = cycle;
    while ((owed.size() != 0 || busy) && cycle - start < CASE_LIMIT) @(posedge clk);
    if (cycle - start >= CASE_LIMIT) mismatch($sformatf("%s did not finish", name));
    repeat (4) @(posedge clk);
  endtask

  task automatic report(string name, int first_errors, int first_outputs);
    if (errors == first_errors && outputs_seen > first_outputs) begin
      passed++;
      $display("pass %s: %0d outputs", name, outputs_seen - first_outputs);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors, %0d outputs", name, errors - first_errors,
               outputs_seen - first_outputs);
    end
  endtask

  // Send one ensemble of lines with the same settings
  task automatic send_ensemble(int rows, int rounds, int window, int gates, int slots,
                               int stall_percent, int kind);
    for (int s = 0; s < slots && !abort_send; s++) begin
      send_line(rows, rounds, window, gates, s, s == 0, s == slots - 1, stall_percent, kind);
    end
  endtask

  // Hold the input idle after reset, and expect no output valid and no busy,
  // both known. Every stage valid must come from reset here, not from the start
  // state of the flops.
  task automatic case_idle();
    int bad = 0;
    for (int c = 0; c < IDLE_CYCLES; c++) begin
      @(posedge clk);
      if (corr.valid !== 1'b0 || busy !== 1'b0) begin
        bad++;
        mismatch($sformatf("idle after reset: valid %b, busy %b", corr.valid, busy));
      end
    end
    if (bad == 0) begin
      passed++;
      $display("pass idle after reset: %0d cycles, no output and not busy", IDLE_CYCLES);
    end else begin
      failed++;
      $display("FAIL idle after reset: %0d of %0d cycles wrong", bad, IDLE_CYCLES);
    end
  endtask

  task automatic case_n2();
    int e0 = errors;
    int o0 = outputs_seen;
    for (int w = 1; w <= WINDOW_MAX; w++) send_ensemble(2, 2, w, 8 + w, 2, 0, 0);
    wait_idle("N = 2");
    report("N = 2, M = 2, a y every cycle, every W", e0, o0);
  endtask

  task automatic case_windows();
    int e0 = errors;
    int o0 = outputs_seen;
    for (int w = WINDOW_MAX; w >= 1; w--) begin
      send_ensemble($urandom_range(16, 2), 16, w, GATES_MIN, 3, 10, 0);
    end
    wait_idle("windows");
    report("every W on the shortest line", e0, o0);
  endtask

  task automatic case_extremes();
    int e0 = errors;
    int o0 = outputs_seen;
    send_ensemble(16, 16, 8, 12, 1, 0, 1);
    send_ensemble(16, 16, 8, 12, 1, 0, 2);
    send_ensemble(16, 16, 7, 12, 2, 0, 3);
    wait_idle("extremes");
    report("largest R0 and R1", e0, o0);
  endtask

  task automatic case_long_line();
    int e0 = errors;
    int o0 = outputs_seen;
    send_ensemble(14, 16, 5, GATES_MAX, 1, 2, 0);
    wait_idle("long line");
    report("1,024 gates, W = 5", e0, o0);
  endtask

  task automatic case_random();
    int e0 = errors;
    int o0 = outputs_seen;
    int lines = 0;
    while (lines < RANDOM_LINES) begin
      int rows = $urandom_range(ROUNDS_MAX, 2);
      int rounds = $urandom_range(ROUNDS_MAX, rows);
      int slots = $urandom_range(4, 1);
      send_ensemble(rows, rounds, $urandom_range(WINDOW_MAX, 1), $urandom_range(40, GATES_MIN),
                    slots, $urandom_range(30, 0), 0);
      lines += slots;
    end
    wait_idle("random");
    report($sformatf("%0d random lines", lines), e0, o0);
  endtask

  task automatic case_reset();
    int e0 = errors;
    int o0;
    fork
      send_ensemble(6, 8, 6, 30, 3, 10, 0);
      begin
        repeat ($urandom_range(700, 200)) @(posedge clk);
        #0.3;
        rst_n = 1'b0;
        abort_send = 1'b1;
      end
    join
    drive('0);
    abort_send = 1'b0;
    repeat (3) @(posedge clk);
    owed.delete();
    #0.3;
    rst_n = 1'b1;
    o0 = outputs_seen;
    send_ensemble(3, 4, 4, 10, 2, 0, 0);
    send_ensemble(2, 2, 8, 9, 1, 0, 0);
    wait_idle("reset");
    report("reset in mid-line, then two ensembles", e0, o0);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    y = '0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    checking = 1'b1;
    @(posedge clk);
    $display("tb_kdb_cf_autocorr: latency %0d, seed %0d", LATENCY, SEED);

    case_idle();
    case_n2();
    case_windows();
    case_extremes();
    case_long_line();
    case_random();
    case_reset();

    $display("cycles %0d, outputs %0d, line tail outputs owed %0d", cycle, outputs_seen, tail_outputs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_kdb_cf_autocorr failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("watchdog: run did not finish in %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_kdb_cf_autocorr watchdog");
  end

endmodule
