// Four-stage signed multiplier

module kdb_split_mul #(
    parameter  int A_W     = 24,
    parameter  int B_W     = 24,
    parameter  int A_LOW_W = A_W / 2,
    parameter  int B_LOW_W = B_W / 2,
    localparam int P_W     = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  localparam int A_HIGH_W = A_W - A_LOW_W;
  localparam int B_HIGH_W = B_W - B_LOW_W;
  localparam int CROSS_SHIFT = (A_LOW_W < B_LOW_W) ? A_LOW_W : B_LOW_W;
  // Split of the final sum, half of the bits above the cross terms
  localparam int SPLIT = CROSS_SHIFT + (P_W - CROSS_SHIFT) / 2;
  localparam int UPPER_W = P_W - SPLIT;

  // Local copies of the operands, so that the source drives few loads
  logic signed [A_W-1:0] a;
  logic signed [B_W-1:0] b;

  always_ff @(posedge clk) begin
    a <= a_i;
    b <= b_i;
  end

  // Four partial products of the halves
  logic signed [A_HIGH_W+B_HIGH_W-1:0] high_high;
  logic signed [   A_HIGH_W+B_LOW_W:0] high_low;
  logic signed [   A_LOW_W+B_HIGH_W:0] low_high;
  logic        [  A_LOW_W+B_LOW_W-1:0] low_low;

  always_ff @(posedge clk) begin
    high_high <= $signed(a[A_W-1:A_LOW_W]) * $signed(b[B_W-1:B_LOW_W]);
    high_low  <= $signed(a[A_W-1:A_LOW_W]) * $signed({1'b0, b[B_LOW_W-1:0]});
    low_high  <= $signed({1'b0, a[A_LOW_W-1:0]}) * $signed(b[B_W-1:B_LOW_W]);
    low_low   <= a[A_LOW_W-1:0] * b[B_LOW_W-1:0];
  end

  // Sum the lower and upper parts apart, the lower carry is at most two
  logic [    P_W-1:0] outer;
  logic [    P_W-1:0] cross_high;
  logic [    P_W-1:0] cross_low;
  logic [  SPLIT+1:0] lower_sum;
  logic [  SPLIT+1:0] lower;
  logic [UPPER_W-1:0] upper;

  assign outer = {high_high, low_low};
  assign cross_high = P_W'(high_low) << A_LOW_W;
  assign cross_low = P_W'(low_high) << B_LOW_W;
  assign lower_sum  = (SPLIT + 2)'(outer[SPLIT-1:0])
                    + (SPLIT + 2)'(cross_high[SPLIT-1:0])
                    + (SPLIT + 2)'(cross_low[SPLIT-1:0]);

  always_ff @(posedge clk) begin
    lower <= lower_sum;
    upper <= outer[P_W-1:SPLIT] + cross_high[P_W-1:SPLIT] + cross_low[P_W-1:SPLIT];
  end

  // Add the lower carry
  always_ff @(posedge clk) begin
    p_o <= {upper + UPPER_W'(lower[SPLIT+1:SPLIT]), lower[SPLIT-1:0]};
  end

endmodule
