// Color-flow clutter filter lane

module kdb_cf_clutter_lane
  import kdb_cf_pkg::*;
(
    input  logic                        clk,
    input  logic                        mul_valid_i,
    input  logic signed [ SAMPLE_W-1:0] x_i_i,
    input  logic signed [ SAMPLE_W-1:0] x_q_i,
    input  logic signed [   COEF_W-1:0] coef_i,
    input  logic                        acc_valid_i,
    input  logic                        acc_first_i,
    output logic signed [      Y_W-1:0] y_i_o,
    output logic signed [      Y_W-1:0] y_q_o
);

  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam logic signed [LANE_ACC_W-1:0] ROUND = LANE_ACC_W'(1) <<< (Y_SHIFT - 1);

  logic signed [ PRODUCT_W-1:0] product_i_q;
  logic signed [ PRODUCT_W-1:0] product_q_q;
  logic signed [LANE_ACC_W-1:0] acc_i_q;
  logic signed [LANE_ACC_W-1:0] acc_q_q;
  logic signed [LANE_ACC_W-1:0] sum_i;
  logic signed [LANE_ACC_W-1:0] sum_q;

  // Multiply the beat by the coefficient
  always_ff @(posedge clk) begin
    if (mul_valid_i) begin
      product_i_q <= x_i_i * coef_i;
      product_q_q <= x_q_i * coef_i;
    end
  end

  // Accumulate from the rounding offset, so the result is a plain shift
  assign sum_i = (acc_first_i ? ROUND : acc_i_q) + LANE_ACC_W'(product_i_q);
  assign sum_q = (acc_first_i ? ROUND : acc_q_q) + LANE_ACC_W'(product_q_q);

  always_ff @(posedge clk) begin
    if (acc_valid_i) begin
      acc_i_q <= sum_i;
      acc_q_q <= sum_q;
    end
  end

  assign y_i_o = sum_i[LANE_ACC_W-1:Y_SHIFT];
  assign y_q_o = sum_q[LANE_ACC_W-1:Y_SHIFT];

endmodule
