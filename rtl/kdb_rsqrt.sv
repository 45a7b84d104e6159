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

  localparam int MUL_STAGES = 5;
  localparam int EXACT_STAGES = 6;
  localparam int INDEX_SHIFT = 9;
  localparam int C0_W = 24;
  localparam int C1_W = 17;
  localparam int SLOPE_FRAC = 8;
  localparam int Y_W = 24;
  localparam int SQUARE_W = 2 * Y_W;
  localparam int SCALED_W = M_W + SQUARE_W - 16;
  localparam int RESIDUAL_W = 18;
  localparam int CORRECTION_W = Y_W + RESIDUAL_W;
  localparam int GAP_W = M_W + Y_W + 1;
  localparam int EXACT_W = M_W + SQUARE_W;
  localparam int PART_W = 22;
  localparam int TOP_W = EXACT_W - 2 * PART_W;
  localparam logic [EXACT_W:0] TWO_62 = (EXACT_W + 1)'(1) << 62;

  // Stage of each result
  localparam int S_SEED = 3;
  localparam int S_SQUARE = S_SEED + MUL_STAGES;
  localparam int S_SCALED = S_SQUARE + MUL_STAGES;
  localparam int S_RESIDUAL = S_SCALED + 1;
  localparam int S_CORRECTION = S_RESIDUAL + MUL_STAGES;
  localparam int S_Y1 = S_CORRECTION + 1;
  localparam int S_SQUARE1 = S_Y1 + MUL_STAGES;
  localparam int S_EXACT = S_SQUARE1 + EXACT_STAGES;
  localparam int S_GAP_START = S_EXACT - MUL_STAGES;
  localparam int S_LOW = S_EXACT + 1;
  localparam int S_MIDDLE = S_LOW + 1;
  localparam int S_HIGH = S_MIDDLE + 1;
  localparam int S_COMPARE = S_HIGH + 1;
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
  logic [M_W-1:0] m [S_SEED:S_GAP_START];

  always_ff @(posedge clk) begin
    y0[S_SEED] <= c0_s2 - Y_W'(slope_s2 >> SLOPE_FRAC);
    m[S_SEED]  <= m_s2;
    for (int stage = S_SEED + 1; stage <= S_CORRECTION; stage++) begin
      y0[stage] <= y0[stage-1];
    end
    for (int stage = S_SEED + 1; stage <= S_GAP_START; stage++) begin
      m[stage] <= m[stage-1];
    end
  end

  // Newton step on the residual 2^62 - m * y0^2
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SQUARE_W-1:0] square;
  logic [SCALED_W-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  kdb_split_mul #(
      .A_W     (Y_W),
      .B_W     (Y_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (MUL_STAGES)
  ) u_square (
      .clk(clk),
      .a_i(y0[S_SEED]),
      .b_i(y0[S_SEED]),
      .p_o(square)
  );

  // The low 16 bits of the square lie below the precision of the Newton step
  kdb_split_mul #(
      .A_W     (M_W),
      .B_W     (SQUARE_W - 16),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (MUL_STAGES)
  ) u_scaled (
      .clk(clk),
      .a_i(m[S_SQUARE]),
      .b_i(square[SQUARE_W-1:16]),
      .p_o(scaled)
  );

  // Bits 33:16 of 2^46 - s are those of -s, the complement of s plus one
  // where the low 16 bits of s are zero, so no carry runs through them
  logic signed [RESIDUAL_W-1:0] residual;

  always_ff @(posedge clk) begin
    residual <= ~scaled[RESIDUAL_W+15:16] + RESIDUAL_W'(scaled[15:0] == '0);
  end

  logic signed [CORRECTION_W-1:0] correction;

  kdb_split_mul #(
      .A_W     (Y_W),
      .B_W     (RESIDUAL_W),
      .A_SIGNED(1'b0),
      .STAGES  (MUL_STAGES)
  ) u_correction (
      .clk(clk),
      .a_i(y0[S_RESIDUAL]),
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

  // Exact product m * y1^2, modulo 2^64, and the step m * (2 * y1 + 1) to
  // m * (y1 + 1)^2
  logic [SQUARE_W-1:0] square1;
  logic [ EXACT_W-1:0] exact;
  logic [   GAP_W-1:0] gap;

  kdb_split_mul #(
      .A_W     (Y_W),
      .B_W     (Y_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (MUL_STAGES)
  ) u_square1 (
      .clk(clk),
      .a_i(y1[S_Y1]),
      .b_i(y1[S_Y1]),
      .p_o(square1)
  );

  kdb_split_mul #(
      .A_W     (M_W),
      .B_W     (SQUARE_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (EXACT_STAGES)
  ) u_exact (
      .clk(clk),
      .a_i(m[S_SQUARE1]),
      .b_i(square1),
      .p_o(exact)
  );

  kdb_split_mul #(
      .A_W     (M_W),
      .B_W     (Y_W + 1),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (MUL_STAGES)
  ) u_gap (
      .clk(clk),
      .a_i(m[S_GAP_START]),
      .b_i({y1[S_GAP_START], 1'b1}),
      .p_o(gap)
  );

  // Add the step to the exact product in three parts and compare both with
  // 2^62
  logic [          PART_W:0] low_sum;
  logic [          PART_W:0] middle_sum;
  logic [           TOP_W:0] high_sum;
  logic [ EXACT_W-1:PART_W] exact_rest;
  logic [EXACT_W-1:2*PART_W] exact_top;
  logic [   GAP_W-1:PART_W] gap_rest;
  logic [        PART_W-1:0] low_bits   [S_MIDDLE:S_HIGH];
  logic [        PART_W-1:0] middle_bits;
  logic                      over_flag  [   S_LOW:S_HIGH];
  logic                      over;
  logic                      under;
  logic [           Q_W-1:0] q;

  always_ff @(posedge clk) begin
    low_sum         <= (PART_W + 1)'(exact[PART_W-1:0]) + (PART_W + 1)'(gap[PART_W-1:0]);
    exact_rest      <= exact[EXACT_W-1:PART_W];
    gap_rest        <= gap[GAP_W-1:PART_W];
    over_flag[S_LOW] <= {1'b0, exact} > TWO_62;
  end

  always_ff @(posedge clk) begin
    middle_sum <= (PART_W + 1)'(exact_rest[2*PART_W-1:PART_W]) + (PART_W + 1)'(gap_rest)
                + (PART_W + 1)'(low_sum[PART_W]);
    exact_top  <= exact_rest[EXACT_W-1:2*PART_W];
    low_bits[S_MIDDLE]  <= low_sum[PART_W-1:0];
    over_flag[S_MIDDLE] <= over_flag[S_LOW];
  end

  always_ff @(posedge clk) begin
    high_sum    <= (TOP_W + 1)'(exact_top) + (TOP_W + 1)'(middle_sum[PART_W]);
    middle_bits <= middle_sum[PART_W-1:0];
    low_bits[S_HIGH]  <= low_bits[S_MIDDLE];
    over_flag[S_HIGH] <= over_flag[S_MIDDLE];
  end

  always_ff @(posedge clk) begin
    over  <= over_flag[S_HIGH];
    under <= {high_sum, middle_bits, low_bits[S_HIGH]} <= TWO_62;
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
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_i |-> m_i[M_W-1:M_W-2] != 2'b00)
  else $error("rsqrt input below 2^14");

  // The seed is close enough for the residual to fit its register
  logic signed [49:0] residual_full;
  logic signed [49:0] residual_top;

  assign residual_full = (50'sd1 <<< 46) - 50'(scaled);
  assign residual_top  = residual_full >>> (15 + RESIDUAL_W);

  a_residual_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid[S_SCALED-1] |-> residual_top == '0 || residual_top == '1)
  else $error("rsqrt residual out of range");
`endif

endmodule
