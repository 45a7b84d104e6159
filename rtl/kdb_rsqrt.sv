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

  localparam int STAGES = 18;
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
  localparam logic [PRODUCT_W:0] TWO_62 = (PRODUCT_W + 1)'(1) << 62;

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
  logic [             Y_W-1:0] y0_s3;
  logic [             M_W-1:0] m_s3;

  always_ff @(posedge clk) begin
    slope_s2 <= c1_s1 * offset_s1;
    c0_s2    <= c0_s1;
    m_s2     <= m_s1;
  end

  always_ff @(posedge clk) begin
    y0_s3 <= c0_s2 - Y_W'(slope_s2 >> SLOPE_FRAC);
    m_s3  <= m_s2;
  end

  // Newton step on the residual 2^62 - m * y0^2. Each product wider than
  // 16 bits takes two stages. The signed products carry headroom bits that
  // these unsigned values never reach.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*Y_W+1:0] square_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  Y_W-1:0] y0_s4;
  logic        [  Y_W-1:0] y0_s5;
  logic        [  M_W-1:0] m_s4;
  logic        [  M_W-1:0] m_s5;

  kdb_split_mul #(
      .A_W(Y_W + 1),
      .B_W(Y_W + 1)
  ) u_square (
      .clk(clk),
      .a_i($signed({1'b0, y0_s3})),
      .b_i($signed({1'b0, y0_s3})),
      .p_o(square_full)
  );

  always_ff @(posedge clk) begin
    y0_s4 <= y0_s3;
    y0_s5 <= y0_s4;
    m_s4  <= m_s3;
    m_s5  <= m_s4;
  end

  // The low 16 bits of the square lie below the precision of the Newton step
  logic signed [M_W+SQUARE_W-16+1:0] scaled_full;
  logic        [            Y_W-1:0] y0_s6;
  logic        [            Y_W-1:0] y0_s7;
  logic        [            M_W-1:0] m_s6;
  logic        [            M_W-1:0] m_s7;

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(SQUARE_W - 16 + 1)
  ) u_scaled (
      .clk(clk),
      .a_i($signed({1'b0, m_s5})),
      .b_i($signed({1'b0, square_full[SQUARE_W-1:16]})),
      .p_o(scaled_full)
  );

  always_ff @(posedge clk) begin
    y0_s6 <= y0_s5;
    y0_s7 <= y0_s6;
    m_s6  <= m_s5;
    m_s7  <= m_s6;
  end

  logic signed [          49:0] residual_full;
  logic signed [RESIDUAL_W-1:0] residual_s8;
  logic        [       Y_W-1:0] y0_s8;
  logic        [       M_W-1:0] m_s8;

  assign residual_full = (50'sd1 <<< 46) - 50'(scaled_full);

  always_ff @(posedge clk) begin
    residual_s8 <= RESIDUAL_W'(residual_full >>> 16);
    y0_s8       <= y0_s7;
    m_s8        <= m_s7;
  end

  logic signed [CORRECTION_W-1:0] correction;
  logic        [         Y_W-1:0] y0_s9;
  logic        [         Y_W-1:0] y0_s10;
  logic        [         M_W-1:0] m_s9;
  logic        [         M_W-1:0] m_s10;

  kdb_split_mul #(
      .A_W(Y_W + 1),
      .B_W(RESIDUAL_W)
  ) u_correction (
      .clk(clk),
      .a_i($signed({1'b0, y0_s8})),
      .b_i(residual_s8),
      .p_o(correction)
  );

  always_ff @(posedge clk) begin
    y0_s9  <= y0_s8;
    y0_s10 <= y0_s9;
    m_s9   <= m_s8;
    m_s10  <= m_s9;
  end

  logic [Y_W-1:0] y1_s11;
  logic [M_W-1:0] m_s11;

  always_ff @(posedge clk) begin
    y1_s11 <= Y_W'($signed({1'b0, y0_s10}) + (correction >>> 31));
    m_s11  <= m_s10;
  end

  // Correct by one either way from the exact product m * y1^2
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  2*Y_W+1:0] square1_full;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [M_W+Y_W+2:0] gap_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    Y_W-1:0] y1_s12;
  logic        [    Y_W-1:0] y1_s13;
  logic        [    M_W-1:0] m_s12;
  logic        [    M_W-1:0] m_s13;

  kdb_split_mul #(
      .A_W(Y_W + 1),
      .B_W(Y_W + 1)
  ) u_square1 (
      .clk(clk),
      .a_i($signed({1'b0, y1_s11})),
      .b_i($signed({1'b0, y1_s11})),
      .p_o(square1_full)
  );

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(Y_W + 2)
  ) u_gap (
      .clk(clk),
      .a_i($signed({1'b0, m_s11})),
      .b_i($signed({1'b0, y1_s11, 1'b1})),
      .p_o(gap_full)
  );

  always_ff @(posedge clk) begin
    y1_s12 <= y1_s11;
    y1_s13 <= y1_s12;
    m_s12  <= m_s11;
    m_s13  <= m_s12;
  end

  logic signed [M_W+SQUARE_W-25+1:0] high_full;
  logic signed [         M_W+25+1:0] low_full;
  logic        [          GAP_W-1:0] gap_s14;
  logic        [          GAP_W-1:0] gap_s15;
  logic        [            Y_W-1:0] y1_s14;
  logic        [            Y_W-1:0] y1_s15;

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(SQUARE_W - 25 + 1)
  ) u_high (
      .clk(clk),
      .a_i($signed({1'b0, m_s13})),
      .b_i($signed({1'b0, square1_full[SQUARE_W-1:25]})),
      .p_o(high_full)
  );

  kdb_split_mul #(
      .A_W(M_W + 1),
      .B_W(25 + 1)
  ) u_low (
      .clk(clk),
      .a_i($signed({1'b0, m_s13})),
      .b_i($signed({1'b0, square1_full[24:0]})),
      .p_o(low_full)
  );

  always_ff @(posedge clk) begin
    gap_s14 <= GAP_W'(gap_full);
    gap_s15 <= gap_s14;
    y1_s14  <= y1_s13;
    y1_s15  <= y1_s14;
  end

  logic [PRODUCT_W-1:0] product_s16;
  logic [    GAP_W-1:0] gap_s16;
  logic [      Y_W-1:0] y1_s16;
  logic                 over_s17;
  logic                 under_s17;
  logic [      Y_W-1:0] y1_s17;
  logic [      Q_W-1:0] q_s18;

  always_ff @(posedge clk) begin
    product_s16 <= (PRODUCT_W'(high_full) << 25) + PRODUCT_W'(low_full);
    gap_s16     <= gap_s15;
    y1_s16      <= y1_s15;
  end

  always_ff @(posedge clk) begin
    over_s17  <= {1'b0, product_s16} > TWO_62;
    under_s17 <= {1'b0, product_s16} + (PRODUCT_W + 1)'(gap_s16) <= TWO_62;
    y1_s17    <= y1_s16;
  end

  always_ff @(posedge clk) begin
    if (over_s17) begin
      q_s18 <= Q_W'(y1_s17) - 1'b1;
    end else if (under_s17) begin
      q_s18 <= Q_W'(y1_s17) + 1'b1;
    end else begin
      q_s18 <= Q_W'(y1_s17);
    end
  end

  assign q_o = q_s18;

`ifndef SYNTHESIS
  a_m_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> m_i[M_W-1:M_W-2] != 2'b00)
  else $error("rsqrt input below 2^14");

  // The seed is close enough for the residual to fit its register
  logic signed [49:0] residual_top;

  assign residual_top = residual_full >>> (15 + RESIDUAL_W);

  a_residual_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid[6] |-> residual_top == '0 || residual_top == '1)
  else $error("rsqrt residual out of range");
`endif

endmodule
