// Reciprocal square root

module kdb_rsqrt #(
    parameter type side_t = logic,
    localparam int M_W = 16,
    localparam int Q_W = 25
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            valid_i,
    input  logic  [M_W-1:0] m_i,
    input  side_t           side_i,
    output logic            valid_o,
    output logic  [Q_W-1:0] q_o,
    output side_t           side_o
);

  localparam int MUL_STAGES = 4;
  localparam int INDEX_SHIFT = 9;
  localparam int C0_W = 24;
  localparam int C1_W = 17;
  localparam int SLOPE_FRAC = 8;
  localparam int Y_W = 24;
  localparam int SQUARE_W = 2 * Y_W;
  localparam int RESIDUAL_W = 18;
  localparam int CORRECTION_W = Y_W + RESIDUAL_W + 1;
  localparam int GAP_W = 41;
  localparam int PRODUCT_W = 64;
  localparam int LOW_SHIFT = 25;
  localparam int MIDDLE_W = 20;
  localparam int UPPER_W = PRODUCT_W - LOW_SHIFT - MIDDLE_W;
  localparam logic [PRODUCT_W:0] TWO_62 = (PRODUCT_W + 1)'(1) << 62;

  // Stage of each result, MUL_STAGES being the latency of kdb_split_mul
  localparam int S_SEED = 3;
  localparam int S_SQUARE = S_SEED + MUL_STAGES;
  localparam int S_SCALED = S_SQUARE + MUL_STAGES;
  localparam int S_RESIDUAL = S_SCALED + 1;
  localparam int S_CORRECTION = S_RESIDUAL + MUL_STAGES;
  localparam int S_Y1 = S_CORRECTION + 1;
  localparam int S_SQUARE1 = S_Y1 + MUL_STAGES;
  localparam int S_EXACT = S_SQUARE1 + MUL_STAGES;
  localparam int S_MIDDLE = S_EXACT + 1;
  localparam int S_PRODUCT = S_MIDDLE + 1;
  localparam int S_COMPARE = S_PRODUCT + 1;
  localparam int STAGES = S_COMPARE + 1;

  // Valid and side payload along the stages
  logic  [STAGES-1:0] valid;
  side_t              side  [STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk) begin
    side[0] <= side_i;
    for (int stage = 1; stage < STAGES; stage++) begin
      side[stage] <= side[stage-1];
    end
  end

  assign valid_o = valid[STAGES-1];
  assign side_o  = side[STAGES-1];

  // Look up the seed segment
  logic [       C0_W-1:0] c0_rom;
  logic [       C1_W-1:0] c1_rom;
  logic [       C0_W-1:0] c0_s1;
  logic [       C1_W-1:0] c1_s1;
  logic [INDEX_SHIFT-1:0] offset_s1;
  logic [        M_W-1:0] m_s1;

  kdb_rsqrt_rom u_rom (
      .index_i(m_i[M_W-1:INDEX_SHIFT]),
      .c0_o   (c0_rom),
      .c1_o   (c1_rom)
  );

  always_ff @(posedge clk) begin
    c0_s1     <= c0_rom;
    c1_s1     <= c1_rom;
    offset_s1 <= m_i[INDEX_SHIFT-1:0];
    m_s1      <= m_i;
  end

  // Interpolate the seed
  logic [C1_W+INDEX_SHIFT-1:0] slope_s2;
  logic [            C0_W-1:0] c0_s2;
  logic [             M_W-1:0] m_s2;

  always_ff @(posedge clk) begin
    slope_s2 <= c1_s1 * offset_s1;
    c0_s2    <= c0_s1;
    m_s2     <= m_s1;
  end

  // Seed, m and the corrected root along the stages that read them
  logic [Y_W-1:0] y0[S_SEED:S_CORRECTION];
  logic [M_W-1:0] m[S_SEED:S_SQUARE1];

  always_ff @(posedge clk) begin
    y0[S_SEED] <= c0_s2 - Y_W'(slope_s2 >> SLOPE_FRAC);
    m[S_SEED]  <= m_s2;
    for (int stage = S_SEED + 1; stage <= S_CORRECTION; stage++) begin
      y0[stage] <= y0[stage-1];
    end
    for (int stage = S_SEED + 1; stage <= S_SQUARE1; stage++) begin
      m[stage] <= m[stage-1];
    end
  end

  // Newton step on the residual 2^62 - m * y0^2. The signed products carry
  // headroom bits that these unsigned values never reach.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*Y_W+1:0] square_full;
  /* verilator lint_on UNUSEDSIGNAL */

  kdb_split_mul #(
      .A_W(Y_W + 1),
      .B_W(Y_W + 1)
  ) u_square (
      .clk(clk),
      .a_i($signed({1'b0, y0[S_SEED]})),
      .b_i($signed({1'b0, y0[S_SEED]})),
      .p_o(square_full)
  );

  // The low 16 bits of the square lie below the precision of the Newton step
  logic signed [M_W+SQUARE_W-16+1:0] scaled_full;

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(SQUARE_W - 16 + 1)
  ) u_scaled (
      .clk(clk),
      .a_i($signed({1'b0, m[S_SQUARE]})),
      .b_i($signed({1'b0, square_full[SQUARE_W-1:16]})),
      .p_o(scaled_full)
  );

  logic signed [          49:0] residual_full;
  logic signed [RESIDUAL_W-1:0] residual;

  assign residual_full = (50'sd1 <<< 46) - 50'(scaled_full);

  always_ff @(posedge clk) begin
    residual <= RESIDUAL_W'(residual_full >>> 16);
  end

  logic signed [CORRECTION_W-1:0] correction;

  kdb_split_mul #(
      .A_W(Y_W + 1),
      .B_W(RESIDUAL_W)
  ) u_correction (
      .clk(clk),
      .a_i($signed({1'b0, y0[S_RESIDUAL]})),
      .b_i(residual),
      .p_o(correction)
  );

  logic [Y_W-1:0] y1[S_Y1:S_COMPARE];

  always_ff @(posedge clk) begin
    y1[S_Y1] <= Y_W'($signed({1'b0, y0[S_CORRECTION]}) + (correction >>> 31));
    for (int stage = S_Y1 + 1; stage <= S_COMPARE; stage++) begin
      y1[stage] <= y1[stage-1];
    end
  end

  // Correct by one either way from the exact product m * y1^2
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  2*Y_W+1:0] square1_full;
  logic signed [M_W+Y_W+2:0] gap_full;
  /* verilator lint_on UNUSEDSIGNAL */

  kdb_split_mul #(
      .A_W(Y_W + 1),
      .B_W(Y_W + 1)
  ) u_square1 (
      .clk(clk),
      .a_i($signed({1'b0, y1[S_Y1]})),
      .b_i($signed({1'b0, y1[S_Y1]})),
      .p_o(square1_full)
  );

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(Y_W + 2)
  ) u_gap (
      .clk(clk),
      .a_i($signed({1'b0, m[S_Y1]})),
      .b_i($signed({1'b0, y1[S_Y1], 1'b1})),
      .p_o(gap_full)
  );

  // The sum is taken modulo 2^64, above the top bits of the high part
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [M_W+SQUARE_W-25+1:0] high_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [         M_W+25+1:0] low_full;
  logic        [          GAP_W-1:0] gap       [S_SQUARE1+1:S_PRODUCT];

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(SQUARE_W - 25 + 1)
  ) u_high (
      .clk(clk),
      .a_i($signed({1'b0, m[S_SQUARE1]})),
      .b_i($signed({1'b0, square1_full[SQUARE_W-1:25]})),
      .p_o(high_full)
  );

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(25 + 1)
  ) u_low (
      .clk(clk),
      .a_i($signed({1'b0, m[S_SQUARE1]})),
      .b_i($signed({1'b0, square1_full[24:0]})),
      .p_o(low_full)
  );

  always_ff @(posedge clk) begin
    gap[S_SQUARE1+1] <= GAP_W'(gap_full);
    for (int stage = S_SQUARE1 + 2; stage <= S_PRODUCT; stage++) begin
      gap[stage] <= gap[stage-1];
    end
  end

  logic [PRODUCT_W-1:0] product;
  logic                 over;
  logic                 under;
  logic [      Q_W-1:0] q;

  // Add the shifted halves, the middle part first with its carry
  logic [   MIDDLE_W:0] middle;
  logic [LOW_SHIFT-1:0] bottom;
  logic [  UPPER_W-1:0] upper;

  always_ff @(posedge clk) begin
    middle  <= (MIDDLE_W + 1)'(high_full[MIDDLE_W-1:0]) + (MIDDLE_W + 1)'(low_full[M_W+LOW_SHIFT+1:LOW_SHIFT]);
    bottom <= low_full[LOW_SHIFT-1:0];
    upper <= high_full[MIDDLE_W+UPPER_W-1:MIDDLE_W];
    product <= {upper + UPPER_W'(middle[MIDDLE_W]), middle[MIDDLE_W-1:0], bottom};
  end

  always_ff @(posedge clk) begin
    over  <= {1'b0, product} > TWO_62;
    under <= {1'b0, product} + (PRODUCT_W + 1)'(gap[S_PRODUCT]) <= TWO_62;
  end

  always_ff @(posedge clk) begin
    if (over) begin
      q <= Q_W'(y1[S_COMPARE]) - 1'b1;
    end else if (under) begin
      q <= Q_W'(y1[S_COMPARE]) + 1'b1;
    end else begin
      q <= Q_W'(y1[S_COMPARE]);
    end
  end

  assign q_o = q;

`ifndef SYNTHESIS
  a_m_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> m_i[M_W-1:M_W-2] != 2'b00)
  else $error("rsqrt input below 2^14");

  // The seed is close enough for the residual to fit its register
  logic signed [49:0] residual_top;

  assign residual_top = residual_full >>> (15 + RESIDUAL_W);

  a_residual_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid[S_SCALED-1] |-> residual_top == '0 || residual_top == '1)
  else $error("rsqrt residual out of range");
`endif

endmodule
