// Reciprocal square root exhaustive testbench

module tb_rsqrt;

  localparam int M_LO = 1 << 14;
  localparam int M_HI = 1 << 16;
  localparam int COUNT = M_HI - M_LO;

  parameter string EXPECT_FILE = "rsqrt_expect.hex";

  logic        clk;
  logic        rst_n;
  logic        valid_in;
  logic [15:0] m_in;
  logic        valid_out;
  logic [24:0] q_out;
  logic [15:0] m_out;
  logic [24:0] expected   [COUNT];
  int          passed = 0;
  int          failed = 0;
  int          seen = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  kdb_rsqrt #(
      .side_t(logic [15:0])
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_in),
      .m_i    (m_in),
      .side_i (m_in),
      .valid_o(valid_out),
      .q_o    (q_out),
      .side_o (m_out)
  );

  // Compare every result with the exact value from the reference file
  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      seen++;
      if (q_out === expected[m_out-M_LO]) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 10)
          $error("m = %0d: q = %0d, expected %0d", m_out, q_out, expected[m_out-M_LO]);
      end
      if (seen % 16384 == 0) $display("%0d of %0d values checked, %0d failed", seen, COUNT, failed);
    end
  end

  initial begin
    expected[0] = 'x;
    $readmemh(EXPECT_FILE, expected);
    if ($isunknown(expected[0]) || $isunknown(expected[COUNT-1])) begin
      $display("cannot read %s", EXPECT_FILE);
      $display("0 passed, 1 failed");
      $fatal(1, "tb_rsqrt: no reference");
    end
    rst_n    = 1'b0;
    valid_in = 1'b0;
    m_in     = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Sweep every m once, one per cycle
    for (int m = M_LO; m < M_HI; m++) begin
      valid_in <= 1'b1;
      m_in     <= 16'(m);
      @(posedge clk);
    end
    valid_in <= 1'b0;
    repeat (64) @(posedge clk);

    if (seen != COUNT) begin
      failed++;
      $error("%0d results for %0d inputs", seen, COUNT);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rsqrt failed");
    $finish;
  end

endmodule
