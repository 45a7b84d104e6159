// Two-stage signed multiplier for setup

module kdb_setup_mul #(
    parameter  int A_W = 33,
    parameter  int B_W = 33,
    localparam int P_W = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  // Split each operand into a signed upper and an unsigned lower limb
  localparam int LIMB_W = 17;
  localparam int A_HI_W = A_W - LIMB_W;
  localparam int B_HI_W = B_W - LIMB_W;

  logic signed [       A_HI_W-1:0] a_hi;
  logic signed [         LIMB_W:0] a_lo;
  logic signed [       B_HI_W-1:0] b_hi;
  logic signed [         LIMB_W:0] b_lo;

  logic signed [A_HI_W+B_HI_W-1:0] prod_hh;
  logic signed [  A_HI_W+LIMB_W:0] prod_hl;
  logic signed [  B_HI_W+LIMB_W:0] prod_lh;
  logic signed [     2*LIMB_W+1:0] prod_ll;

  assign a_hi = a_i[A_W-1:LIMB_W];
  assign a_lo = {1'b0, a_i[LIMB_W-1:0]};
  assign b_hi = b_i[B_W-1:LIMB_W];
  assign b_lo = {1'b0, b_i[LIMB_W-1:0]};

  // Form the limb products
  always_ff @(posedge clk) begin
    prod_hh <= a_hi * b_hi;
    prod_hl <= a_hi * b_lo;
    prod_lh <= a_lo * b_hi;
    prod_ll <= a_lo * b_lo;
  end

  // Add them at their weights
  always_ff @(posedge clk) begin
    p_o <= (P_W'(prod_hh) <<< (2 * LIMB_W))
         + ((P_W'(prod_hl) + P_W'(prod_lh)) <<< LIMB_W)
         + P_W'(prod_ll);
  end

`ifndef SYNTHESIS
  initial
    assert (A_W > LIMB_W && B_W > LIMB_W)
    else $error("kdb_setup_mul operands must be wider than one limb");
`endif

endmodule
