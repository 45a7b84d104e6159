// Three-stage signed multiplier for setup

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

  // The top limb of each operand is signed and the others unsigned
  localparam int LIMB_W = 12;
  localparam int A_LIMBS = (A_W + LIMB_W - 1) / LIMB_W;
  localparam int B_LIMBS = (B_W + LIMB_W - 1) / LIMB_W;
  localparam int TERMS = A_LIMBS * B_LIMBS;
  localparam int SPLIT = 3 * LIMB_W;
  localparam int HI_W = P_W - SPLIT;
  localparam int CARRY_W = $clog2(TERMS);

  logic signed [LIMB_W:0] a_limb[A_LIMBS];
  logic signed [LIMB_W:0] b_limb[B_LIMBS];
  logic        [ P_W-1:0] term  [  TERMS];

  for (genvar i = 0; i < A_LIMBS; i++) begin : g_a_limb
    if (i < A_LIMBS - 1) begin : g_low
      assign a_limb[i] = {1'b0, a_i[i*LIMB_W+:LIMB_W]};
    end else begin : g_top
      assign a_limb[i] = (LIMB_W + 1)'($signed(a_i[A_W-1:i*LIMB_W]));
    end
  end

  for (genvar j = 0; j < B_LIMBS; j++) begin : g_b_limb
    if (j < B_LIMBS - 1) begin : g_low
      assign b_limb[j] = {1'b0, b_i[j*LIMB_W+:LIMB_W]};
    end else begin : g_top
      assign b_limb[j] = (LIMB_W + 1)'($signed(b_i[B_W-1:j*LIMB_W]));
    end
  end

  // Stage 1: limb products
  for (genvar i = 0; i < A_LIMBS; i++) begin : g_row
    for (genvar j = 0; j < B_LIMBS; j++) begin : g_col
      // A product of two unsigned limbs needs no sign bit
      localparam bit SIGNED_PROD = i == A_LIMBS - 1 || j == B_LIMBS - 1;
      localparam int PROD_W = SIGNED_PROD ? 2 * LIMB_W + 1 : 2 * LIMB_W;

      logic [PROD_W-1:0] prod;
      logic              sign;

      always_ff @(posedge clk) begin
        prod <= PROD_W'(a_limb[i] * b_limb[j]);
      end

      // Extend and place at the limb weight
      assign sign = SIGNED_PROD && prod[PROD_W-1];
      assign term[i*B_LIMBS+j] = P_W'($signed({sign, prod})) << (LIMB_W * (i + j));
    end
  end

  // Stage 2: low sum with its carry, high sum without
  logic [SPLIT+CARRY_W-1:0] lo_sum;
  logic [         HI_W-1:0] hi_sum;
  logic [        SPLIT-1:0] lo_q;
  logic [      CARRY_W-1:0] carry_q;
  logic [         HI_W-1:0] hi_q;

  always_comb begin
    lo_sum = '0;
    hi_sum = '0;
    for (int k = 0; k < TERMS; k++) begin
      lo_sum += (SPLIT + CARRY_W)'(term[k][SPLIT-1:0]);
      hi_sum += term[k][P_W-1:SPLIT];
    end
  end

  always_ff @(posedge clk) begin
    lo_q    <= lo_sum[SPLIT-1:0];
    carry_q <= lo_sum[SPLIT+:CARRY_W];
    hi_q    <= hi_sum;
  end

  // Stage 3: carry into the high part
  always_ff @(posedge clk) begin
    p_o <= {hi_q + HI_W'(carry_q), lo_q};
  end

`ifndef SYNTHESIS
  initial
    assert (P_W > SPLIT)
    else $error("kdb_setup_mul product must be wider than its low part");
`endif

endmodule
