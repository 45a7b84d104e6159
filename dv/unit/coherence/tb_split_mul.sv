// Split multiplier testbench

module split_mul_check #(
    parameter  int    A_W         = 24,
    parameter  int    B_W         = 24,
    parameter  bit    A_SIGNED    = 1'b1,
    parameter  bit    B_SIGNED    = 1'b1,
    parameter  int    STAGES      = 5,
    parameter  int    ROUND_SHIFT = 0,
    parameter  string NAME        = "mul",
    localparam int    P_W         = A_W + B_W
) (
    input  logic clk,
    input  logic drive,
    output int   passed,
    output int   failed
);

  logic signed [A_W-1:0] a;
  logic signed [B_W-1:0] b;
  logic                  a_valid;
  logic signed [P_W-1:0] p;
  logic signed [P_W-1:0] expected[1:STAGES];
  logic        [ STAGES:1] valid;
  logic signed [P_W-1:0] offset;
  logic signed [P_W-1:0] a_full;
  logic signed [P_W-1:0] b_full;

  kdb_split_mul #(
      .A_W        (A_W),
      .B_W        (B_W),
      .A_SIGNED   (A_SIGNED),
      .B_SIGNED   (B_SIGNED),
      .STAGES     (STAGES),
      .ROUND_SHIFT(ROUND_SHIFT)
  ) u_dut (
      .clk(clk),
      .a_i(a),
      .b_i(b),
      .p_o(p)
  );

  assign offset = (ROUND_SHIFT > 0) ? P_W'(1) << (ROUND_SHIFT - 1) : '0;
  assign a_full = A_SIGNED ? P_W'(a) : P_W'(unsigned'(a));
  assign b_full = B_SIGNED ? P_W'(b) : P_W'(unsigned'(b));

  // Draw an operand, often at a limit of its range
  function automatic logic [63:0] draw(int width);
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    case ($urandom_range(0, 7))
      0: value = '0;
      1: value = '1;
      2: value = 64'(1) << (width - 1);
      3: value = (64'(1) << (width - 1)) - 1;
      default: ;
    endcase
    return value;
  endfunction

  initial begin
    passed  = 0;
    failed  = 0;
    a_valid = 1'b0;
    valid   = '0;
  end

  // Drive a new pair every cycle and compare its product STAGES cycles later
  always @(posedge clk) begin
    a       <= A_W'(draw(A_W));
    b       <= B_W'(draw(B_W));
    a_valid <= drive;
    valid   <= {valid[STAGES-1:1], a_valid};
    expected[1] <= a_full * b_full + offset;
    for (int stage = 2; stage <= STAGES; stage++) expected[stage] <= expected[stage-1];
    if (valid[STAGES]) begin
      if (p === expected[STAGES]) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 5) $error("%s: result %0d, expected %0d", NAME, p, expected[STAGES]);
      end
    end
  end

endmodule

module tb_split_mul;

  parameter int SEED = 1;
  parameter int COUNT = 20000;

  localparam int SHAPES = 10;

  logic clk;
  logic drive;
  int   passed [SHAPES];
  int   failed [SHAPES];
  int   total_passed;
  int   total_failed;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Every shape that the coherence unit builds, and one of a single limb
  split_mul_check #(.A_W(24), .B_W(24), .STAGES(5), .NAME("window"))
      u_window (.clk(clk), .drive(drive), .passed(passed[0]), .failed(failed[0]));
  split_mul_check #(.A_W(53), .B_W(25), .B_SIGNED(0), .STAGES(6), .NAME("t"))
      u_t (.clk(clk), .drive(drive), .passed(passed[1]), .failed(failed[1]));
  split_mul_check #(.A_W(19), .B_W(25), .B_SIGNED(0), .STAGES(5), .NAME("rho"))
      u_rho (.clk(clk), .drive(drive), .passed(passed[2]), .failed(failed[2]));
  split_mul_check #(.A_W(16), .B_W(32), .A_SIGNED(0), .STAGES(5), .ROUND_SHIFT(15), .NAME("scaled"))
      u_scaled (.clk(clk), .drive(drive), .passed(passed[3]), .failed(failed[3]));
  split_mul_check #(.A_W(24), .B_W(24), .A_SIGNED(0), .B_SIGNED(0), .STAGES(5), .NAME("square"))
      u_square (.clk(clk), .drive(drive), .passed(passed[4]), .failed(failed[4]));
  split_mul_check #(.A_W(16), .B_W(32), .A_SIGNED(0), .B_SIGNED(0), .STAGES(5), .NAME("root scaled"))
      u_root_scaled (.clk(clk), .drive(drive), .passed(passed[5]), .failed(failed[5]));
  split_mul_check #(.A_W(24), .B_W(18), .A_SIGNED(0), .STAGES(5), .NAME("correction"))
      u_correction (.clk(clk), .drive(drive), .passed(passed[6]), .failed(failed[6]));
  split_mul_check #(.A_W(16), .B_W(48), .A_SIGNED(0), .B_SIGNED(0), .STAGES(6), .NAME("exact"))
      u_exact (.clk(clk), .drive(drive), .passed(passed[7]), .failed(failed[7]));
  split_mul_check #(.A_W(16), .B_W(25), .A_SIGNED(0), .B_SIGNED(0), .STAGES(5), .NAME("gap"))
      u_gap (.clk(clk), .drive(drive), .passed(passed[8]), .failed(failed[8]));
  split_mul_check #(.A_W(9), .B_W(7), .STAGES(4), .ROUND_SHIFT(3), .NAME("single limb"))
      u_single (.clk(clk), .drive(drive), .passed(passed[9]), .failed(failed[9]));

  initial begin
    void'($urandom(SEED));
    drive = 1'b0;
    repeat (4) @(posedge clk);
    drive <= 1'b1;
    repeat (COUNT) @(posedge clk);
    drive <= 1'b0;
    repeat (10) @(posedge clk);

    // Count a shape as passed when every one of its products matched
    total_passed = 0;
    total_failed = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      $display("shape %0d: %0d products matched, %0d differed", shape, passed[shape], failed[shape]);
      if (failed[shape] == 0 && passed[shape] == COUNT) begin
        total_passed++;
      end else begin
        total_failed++;
      end
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_split_mul failed");
    $finish;
  end

endmodule
