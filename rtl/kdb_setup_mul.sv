// Pipelined signed multiplier and dot product for setup

module kdb_setup_mul #(
    parameter  int A_W    = 33,
    parameter  int B_W    = 33,
    parameter  int PAIRS  = 1,
    parameter  bit SUB    = 1'b0,
    parameter  int ROUND  = 0,
    localparam int P_W    = A_W + B_W + PAIRS - 1
) (
    input  logic                            clk,
    input  logic        [PAIRS-1:0][A_W-1:0] a_i,
    input  logic        [PAIRS-1:0][B_W-1:0] b_i,
    output logic signed [       P_W-1:0]     p_o
);

  // The result is a0 b0, plus or minus (SUB) a1 b1 with two pairs, plus 2^(ROUND-1)
  // for a nonzero ROUND, so that a shift by ROUND rounds half up. Operands split
  // into 11-bit unsigned limbs and a signed top limb of up to 12 bits.
  localparam int LIMB_W = 11;
  localparam int A_LIMBS = (A_W - 2) / LIMB_W + 1;
  localparam int B_LIMBS = (B_W - 2) / LIMB_W + 1;
  localparam int PRODUCTS = A_LIMBS * B_LIMBS;
  localparam int LEAVES = PAIRS * PRODUCTS + 1;
  localparam int LEVELS = 6;
  localparam int PART_0 = (P_W + 2) / 3;
  localparam int PART_1 = (P_W - PART_0 + 1) / 2;
  localparam int PART_2 = P_W - PART_0 - PART_1;
  localparam int BASE_2 = PART_0 + PART_1;

  // A subtracted leaf enters inverted, and the ones that complete its negation join
  // the rounding constant
  localparam logic [P_W-1:0] HALF = ROUND > 0 ? P_W'(1) << (ROUND - 1) : '0;
  localparam logic [P_W-1:0] CONSTANT = SUB ? HALF + P_W'(PRODUCTS) : HALF;

  function automatic int rows_after(input int levels);
    int rows = LEAVES;
    for (int l = 0; l < levels; l++) rows -= rows / 3;
    return rows;
  endfunction

  logic [P_W-1:0] leaf[LEAVES];

  // Stages 1 and 2: operand copies, then limb products
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    logic signed [LIMB_W:0] a_limb[A_LIMBS];
    logic signed [LIMB_W:0] b_limb[B_LIMBS];

    for (genvar i = 0; i < A_LIMBS; i++) begin : g_a_limb
      if (i < A_LIMBS - 1) begin : g_low
        assign a_limb[i] = {1'b0, a_i[p][i*LIMB_W+:LIMB_W]};
      end else begin : g_top
        assign a_limb[i] = (LIMB_W + 1)'($signed(a_i[p][A_W-1:i*LIMB_W]));
      end
    end

    for (genvar j = 0; j < B_LIMBS; j++) begin : g_b_limb
      if (j < B_LIMBS - 1) begin : g_low
        assign b_limb[j] = {1'b0, b_i[p][j*LIMB_W+:LIMB_W]};
      end else begin : g_top
        assign b_limb[j] = (LIMB_W + 1)'($signed(b_i[p][B_W-1:j*LIMB_W]));
      end
    end

    for (genvar i = 0; i < A_LIMBS; i++) begin : g_row
      for (genvar j = 0; j < B_LIMBS; j++) begin : g_col
        logic signed [    LIMB_W:0] a_copy;
        logic signed [    LIMB_W:0] b_copy;
        logic signed [2*LIMB_W+1:0] prod;
        logic        [     P_W-1:0] placed;

        // Give every limb product operand registers of its own, so that one register
        // drives one product. The keep attribute stops synthesis from joining the
        // equal copies back into one register with every product as its load.
        (* keep *)
        always_ff @(posedge clk) begin
          a_copy <= a_limb[i];
          b_copy <= b_limb[j];
        end

        // Keep the products in place too, or synthesis moves them into the adders
        (* keep *)
        always_ff @(posedge clk) begin
          prod <= a_copy * b_copy;
        end

        assign placed = P_W'(prod) << (LIMB_W * (i + j));
        assign leaf[p*PRODUCTS+i*B_LIMBS+j] = (SUB && p == 1) ? ~placed : placed;
      end
    end
  end

  assign leaf[LEAVES-1] = CONSTANT;

  // Stage 3: carry-save reduction to two rows, three rows into two at each level
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int ROWS = rows_after(l);
    localparam int GROUPS = ROWS / 3;

    logic [P_W-1:0] row_in [LEAVES];
    logic [P_W-1:0] row_out[LEAVES];

    if (l == 0) begin : g_first
      assign row_in = leaf;
    end else begin : g_next
      assign row_in = g_level[l-1].row_out;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [P_W-1:0] x, y, z;

      assign x = row_in[3*g];
      assign y = row_in[3*g+1];
      assign z = row_in[3*g+2];
      assign row_out[2*g] = x ^ y ^ z;
      assign row_out[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * GROUPS; r < LEAVES; r++) begin : g_pass
      assign row_out[r-GROUPS] = r < ROWS ? row_in[r] : '0;
    end

    for (genvar r = LEAVES - GROUPS; r < LEAVES; r++) begin : g_empty
      assign row_out[r] = '0;
    end
  end

  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  (* keep *)
  always_ff @(posedge clk) begin
    sum_q   <= g_level[LEVELS-1].row_out[0];
    carry_q <= g_level[LEVELS-1].row_out[1];
  end

  // Stages 4 and 5: three parts with their carries, then the carries between parts
  logic [PART_0:0] part_0_q;
  logic [PART_1:0] part_1_q;
  logic [PART_2-1:0] part_2_q;
  logic carry_2;

  (* keep *)
  always_ff @(posedge clk) begin
    part_0_q <= (PART_0 + 1)'(sum_q[PART_0-1:0]) + (PART_0 + 1)'(carry_q[PART_0-1:0]);
    part_1_q <= (PART_1 + 1)'(sum_q[BASE_2-1:PART_0]) + (PART_1 + 1)'(carry_q[BASE_2-1:PART_0]);
    part_2_q <= sum_q[P_W-1:BASE_2] + carry_q[P_W-1:BASE_2];
  end

  // Part 2 takes the carry out of part 1, or that of part 0 through an all-ones part 1
  assign carry_2 = part_1_q[PART_1] || (&part_1_q[PART_1-1:0] && part_0_q[PART_0]);

  always_ff @(posedge clk) begin
    p_o <= {part_2_q + PART_2'(carry_2), part_1_q[PART_1-1:0] + PART_1'(part_0_q[PART_0]),
            part_0_q[PART_0-1:0]};
  end

`ifndef SYNTHESIS
  initial
    assert (rows_after(LEVELS) <= 2 && PAIRS >= 1 && PAIRS <= 2 && ROUND < P_W - 1)
    else $error("kdb_setup_mul cannot reduce %0d leaves in %0d levels", LEAVES, LEVELS);
`endif

endmodule
