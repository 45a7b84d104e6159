// Reciprocal square root against its golden copy

module tb_rsqrt_equiv;

  localparam int M_W = 16;
  localparam int Q_W = 25;
  localparam int SIDE_W = 8;
  localparam int CODES = 1 << M_W;
  localparam int M_MIN = 1 << (M_W - 2);
  localparam int RUN_MAX = 4096;
  localparam int GAP_MAX = 3;
  localparam int HISTORY = 256;
  localparam int LATENCY_MAX = 128;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PROGRESS_STEP = 8192;
  localparam int REPORT_LIMIT = 10;

  typedef logic [SIDE_W-1:0] side_t;

  typedef struct packed {
    logic           code_cycle;
    logic           valid;
    logic [M_W-1:0] m;
    side_t          side;
  } record_t;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              valid_in = 1'b0;
  logic    [M_W-1:0] m_in = '0;
  side_t             side_in = '0;
  logic              golden_valid;
  logic    [Q_W-1:0] golden_q;
  side_t             golden_side;
  logic              mutant_valid;
  logic    [Q_W-1:0] mutant_q;
  side_t             mutant_side;

  record_t           history            [HISTORY];
  bit                compared           [  CODES];
  int                order              [  CODES];
  int                cycle = 0;
  int                latency = 0;
  int                pulse_cycle = 0;
  int                compared_codes = 0;
  int                mismatches = 0;
  int                bench_errors = 0;
  int                first_cycle = -1;
  int                first_code = -1;
  int                runs = 0;

  always #1.25 clk = ~clk;

  kdb_golden_rsqrt #(
      .side_t(side_t)
  ) u_golden (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_in),
      .m_i    (m_in),
      .side_i (side_in),
      .valid_o(golden_valid),
      .q_o    (golden_q),
      .side_o (golden_side)
  );

  kdb_rsqrt #(
      .side_t(side_t)
  ) u_mutant (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_in),
      .m_i    (m_in),
      .side_i (side_in),
      .valid_o(mutant_valid),
      .q_o    (mutant_q),
      .side_o (mutant_side)
  );

  // Compare both units, and the golden one with the inputs it was given
  task automatic check_outputs();
    record_t expected;
    bit      same;
    same = mutant_valid === golden_valid && mutant_q === golden_q && mutant_side === golden_side;
    if (!same) begin
      if (mismatches == 0) first_cycle = cycle;
      mismatches++;
      if (mismatches <= REPORT_LIMIT)
        $display(
            "cycle %0d: valid %b/%b, q %h/%h, side %h/%h (golden/copy)",
            cycle,
            golden_valid,
            mutant_valid,
            golden_q,
            mutant_q,
            golden_side,
            mutant_side
        );
    end

    if (latency == 0) begin
      if (golden_valid === 1'b1) latency = cycle - pulse_cycle;
      return;
    end

    expected = history[(cycle-latency)%HISTORY];
    if (golden_valid !== expected.valid || (expected.valid && golden_side !== expected.side)) begin
      bench_errors++;
      if (bench_errors <= REPORT_LIMIT)
        $display(
            "cycle %0d: golden valid %b side %h, driven %b %h",
            cycle,
            golden_valid,
            golden_side,
            expected.valid,
            expected.side
        );
    end

    if (!expected.code_cycle) return;
    if (!same && first_code < 0) first_code = int'(expected.m);
    if (same && !$isunknown(golden_q) && !compared[expected.m]) begin
      compared[expected.m] = 1'b1;
      compared_codes++;
      if (compared_codes % PROGRESS_STEP == 0)
        $display(
            "%0d of %0d codes compared, %0d mismatching cycles", compared_codes, CODES, mismatches
        );
    end
  endtask

  // Check the cycle that ends, then drive the next one
  task automatic step(input logic code_cycle, input logic valid, input logic [M_W-1:0] m);
    @(negedge clk);
    if (rst_n) check_outputs();
    valid_in               = valid;
    m_in                   = m;
    side_in                = side_t'($urandom);
    history[cycle%HISTORY] = '{code_cycle: code_cycle, valid: valid, m: m, side: side_in};
    cycle++;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(1'b0, 1'b0, M_W'($urandom));
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("equivalence: error, watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_rsqrt_equiv: watchdog");
  end

  initial begin
    int index;
    int run_length;
    int swap;

    $display("comparing the reciprocal square root with its golden copy over %0d codes", CODES);
    for (int code = 0; code < CODES; code++) order[code] = code;
    for (int code = CODES - 1; code > 0; code--) begin
      swap = $urandom_range(code, 0);
      {order[code], order[swap]} = {order[swap], order[code]};
    end

    // Reset, then time one pulse through the golden unit
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    pulse_cycle = cycle;
    step(1'b0, 1'b1, M_W'($urandom_range(CODES - 1, M_MIN)));
    while (latency == 0 && cycle < pulse_cycle + LATENCY_MAX) idle(1);
    if (latency == 0 || latency >= HISTORY) begin
      $display("equivalence: error, no result of the golden unit within %0d cycles", LATENCY_MAX);
      $fatal(1, "tb_rsqrt_equiv: no latency");
    end
    $display("latency %0d cycles", latency);
    idle(latency);

    // Send runs of codes in random order with random gaps, and flush after each.
    // Codes below 2^14 go in with valid low, because the unit refuses them as
    // valid, and their results are compared all the same.
    index = 0;
    while (index < CODES) begin
      run_length = $urandom_range(RUN_MAX, 1);
      for (int sent = 0; sent < run_length && index < CODES; sent++) begin
        if ($urandom_range(3, 0) == 0) idle($urandom_range(GAP_MAX, 1));
        step(1'b1, order[index] >= M_MIN, M_W'(order[index]));
        index++;
      end
      idle(latency + $urandom_range(4, 1));
      runs++;
    end

    // Report the verdict
    $display("%0d runs, %0d cycles, %0d of %0d codes compared, %0d mismatching cycles", runs,
             cycle, compared_codes, CODES, mismatches);
    if (bench_errors != 0) begin
      $display("equivalence: error, the golden unit disagreed with its inputs %0d times",
               bench_errors);
      $error("tb_rsqrt_equiv: golden unit out of step");
    end else if (mismatches != 0) begin
      $display("equivalence: not equivalent, %0d mismatching cycles from cycle %0d%s", mismatches,
               first_cycle, first_code < 0 ? "" : $sformatf(", first code %0d", first_code));
      $error("tb_rsqrt_equiv: copy differs");
    end else if (compared_codes != CODES) begin
      $display("equivalence: error, %0d of %0d codes compared", compared_codes, CODES);
      $error("tb_rsqrt_equiv: incomplete");
    end else begin
      $display("equivalence: equivalent");
    end
    $finish;
  end

endmodule
