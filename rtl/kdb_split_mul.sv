// Two-stage signed multiplier

module kdb_split_mul #(
    parameter  int A_W   = 24,
    parameter  int B_W   = 24,
    parameter  int LOW_W = B_W / 2,
    localparam int P_W   = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  localparam int HIGH_W = B_W - LOW_W;

  // Multiply by each half of b
  logic signed [A_W+HIGH_W-1:0] high;
  logic signed [   A_W+LOW_W:0] low;

  always_ff @(posedge clk) begin
    high <= a_i * $signed(b_i[B_W-1:LOW_W]);
    low  <= a_i * $signed({1'b0, b_i[LOW_W-1:0]});
  end

  // Add the shifted halves
  always_ff @(posedge clk) begin
    p_o <= (P_W'(high) <<< LOW_W) + P_W'(low);
  end

endmodule
