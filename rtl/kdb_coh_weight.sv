// Coherence weight and weighted main sum

module kdb_coh_weight
  import kdb_pkg::*;
#(
    parameter int WINDOW_W   = 53,
    parameter int BEAM_IDX_W = BEAM_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          valid_i,
    input  logic         [BEAM_IDX_W-1:0] beam_i,
    input  logic                          last_i,
    input  kdb_out_tag_t                  tag_i,
    input  logic signed  [  WINDOW_W-1:0] ab_i,
    input  logic         [  WINDOW_W-1:0] aa_i,
    input  logic         [  WINDOW_W-1:0] bb_i,
    input  logic signed  [     SUM_W-1:0] main_i,
    input  logic         [  WEIGHT_W-1:0] eps_i,
    input  logic                          weigh_i,
    input  logic                          sample_i,
    output logic                          valid_o,
    output logic         [BEAM_IDX_W-1:0] beam_o,
    output logic                          last_o,
    output kdb_out_tag_t                  tag_o,
    output logic         [     SUM_W-1:0] main_o
);

  localparam int T_STAGES = 6;
  localparam int RHO_STAGES = 5;
  localparam int MAIN_STAGES = 5;
  localparam int M_W = 16;
  localparam int Q_W = 25;
  localparam int EXP_W = 5;
  localparam int SHIFT_W = 6;
  localparam int PRODUCT_W = WINDOW_W + Q_W;
  localparam int T_W = 19;
  localparam int RHO_W = 18;
  localparam int SCALED_W = SUM_W + WEIGHT_W;
  localparam logic [M_W-1:0] M_FLOOR = 16'h4000;

  typedef struct packed {
    logic [BEAM_IDX_W-1:0]      beam;
    logic                       last;
    kdb_out_tag_t               tag;
    logic signed [WINDOW_W-1:0] ab;
    logic [SHIFT_W-1:0]         shift;
    logic                       zero;
    logic signed [SUM_W-1:0]    main;
    logic [WEIGHT_W-1:0]        eps;
    logic                       weigh;
    logic sample;
  } item_t;

  // Capture the window sums
  logic                 valid_s1;
  item_t                item_s1;
  logic  [WINDOW_W-1:0] aa_s1;
  logic  [WINDOW_W-1:0] bb_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    item_s1.beam   <= beam_i;
    item_s1.last   <= last_i;
    item_s1.tag    <= tag_i;
    item_s1.ab     <= ab_i;
    item_s1.shift  <= '0;
    item_s1.zero   <= aa_i == '0 || bb_i == '0;
    item_s1.main   <= main_i;
    item_s1.eps    <= eps_i;
    item_s1.weigh  <= weigh_i;
    item_s1.sample <= sample_i;
    aa_s1          <= aa_i;
    bb_s1          <= bb_i;
  end

  // Find e = floor(floor(log2 X) / 2) for both energies
  function automatic logic [EXP_W-1:0] half_log2(logic [WINDOW_W-1:0] value);
    logic [EXP_W-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < WINDOW_W; bit_index++) begin
      if (value[bit_index]) result = EXP_W'(bit_index / 2);
    end
    return result;
  endfunction

  logic                 valid_s2;
  item_t                item_s2;
  logic  [WINDOW_W-1:0] aa_s2;
  logic  [WINDOW_W-1:0] bb_s2;
  logic  [   EXP_W-1:0] aa_exp_s2;
  logic  [   EXP_W-1:0] bb_exp_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    item_s2       <= item_s1;
    item_s2.shift <= SHIFT_W'(half_log2(aa_s1)) + SHIFT_W'(half_log2(bb_s1)) + SHIFT_W'(8);
    aa_s2         <= aa_s1;
    bb_s2         <= bb_s1;
    aa_exp_s2     <= half_log2(aa_s1);
    bb_exp_s2     <= half_log2(bb_s1);
  end

  // Normalize to m in [2^14, 2^16)
  function automatic logic [M_W-1:0] normalize(logic [WINDOW_W-1:0] value,
                                               logic [EXP_W-1:0] exponent);
    if (2 * exponent >= 14) begin
      return M_W'(value >> (2 * exponent - 14));
    end
    return M_W'(value << (14 - 2 * exponent));
  endfunction

  logic            valid_s3;
  item_t           item_s3;
  logic  [M_W-1:0] aa_m_s3;
  logic  [M_W-1:0] bb_m_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  // Feed 2^14 for an empty window, whose weight does not use the root
  always_ff @(posedge clk) begin
    item_s3 <= item_s2;
    aa_m_s3 <= item_s2.zero ? M_FLOOR : normalize(aa_s2, aa_exp_s2);
    bb_m_s3 <= item_s2.zero ? M_FLOOR : normalize(bb_s2, bb_exp_s2);
  end

  // Reciprocal square roots of both energies
  logic            root_valid;
  item_t           root_item;
  logic  [Q_W-1:0] aa_q;
  logic  [Q_W-1:0] bb_q;
  logic            bb_valid;
  logic            unused_bb_side;

  kdb_rsqrt #(
      .side_t(item_t)
  ) u_rsqrt_aa (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_s3),
      .m_i    (aa_m_s3),
      .side_i (item_s3),
      .valid_o(root_valid),
      .q_o    (aa_q),
      .side_o (root_item)
  );

  kdb_rsqrt #(
      .side_t(logic)
  ) u_rsqrt_bb (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_s3),
      .m_i    (bb_m_s3),
      .side_i (1'b0),
      .valid_o(bb_valid),
      .q_o    (bb_q),
      .side_o (unused_bb_side)
  );

  // Multiply S_AB by q_AA
  logic signed [PRODUCT_W-1:0] t_product;
  logic        [ T_STAGES:1] valid_tmul;
  item_t                     item_tmul  [1:T_STAGES];
  logic        [    Q_W-1:0] bb_q_tmul  [1:T_STAGES];

  kdb_split_mul #(
      .A_W     (WINDOW_W),
      .B_W     (Q_W),
      .B_SIGNED(1'b0),
      .STAGES  (T_STAGES)
  ) u_t (
      .clk(clk),
      .a_i(root_item.ab),
      .b_i(aa_q),
      .p_o(t_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_tmul <= '0;
    end else begin
      valid_tmul <= {valid_tmul[T_STAGES-1:1], root_valid};
    end
  end

  always_ff @(posedge clk) begin
    item_tmul[1] <= root_item;
    bb_q_tmul[1] <= bb_q;
    for (int stage = 2; stage <= T_STAGES; stage++) begin
      item_tmul[stage] <= item_tmul[stage-1];
      bb_q_tmul[stage] <= bb_q_tmul[stage-1];
    end
  end

  // t = floor(S_AB * q_AA / 2^(e_AA + e_BB + 8))
  logic                        t_valid;
  // Later stages carry the whole item but read only part of it
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                       t_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      Q_W-1:0] t_bb_q;
  logic signed [PRODUCT_W-1:0] t_full;
  logic signed [      T_W-1:0] t;

  assign t_full = t_product >>> item_tmul[T_STAGES].shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
    end else begin
      t_valid <= valid_tmul[T_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    t_item <= item_tmul[T_STAGES];
    t_bb_q <= bb_q_tmul[T_STAGES];
    t      <= T_W'(t_full);
  end

  // rho = min(floor(t * q_BB / 2^25), 32768)
  logic        [RHO_STAGES:1] valid_p;
  /* verilator lint_off UNUSEDSIGNAL */
  item_t                      item_p      [1:RHO_STAGES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ T_W+Q_W-1:0] rho_product;

  kdb_split_mul #(
      .A_W     (T_W),
      .B_W     (Q_W),
      .B_SIGNED(1'b0),
      .STAGES  (RHO_STAGES)
  ) u_rho (
      .clk(clk),
      .a_i(t),
      .b_i(t_bb_q),
      .p_o(rho_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p <= '0;
    end else begin
      valid_p <= {valid_p[RHO_STAGES-1:1], t_valid};
    end
  end

  always_ff @(posedge clk) begin
    item_p[1] <= t_item;
    for (int stage = 2; stage <= RHO_STAGES; stage++) begin
      item_p[stage] <= item_p[stage-1];
    end
  end

  // Pick the weight
  logic signed  [     RHO_W-1:0] rho;
  logic         [  WEIGHT_W-1:0] weight;
  logic                          valid_p2;
  logic         [BEAM_IDX_W-1:0] beam_p2;
  logic                          last_p2;
  kdb_out_tag_t                  tag_p2;
  logic signed  [     SUM_W-1:0] main_p2;
  logic                          sample_p2;
  logic         [  WEIGHT_W-1:0] weight_p2;

  assign rho = RHO_W'(rho_product >>> 25);

  always_comb begin
    if (!item_p[RHO_STAGES].weigh) begin
      weight = WEIGHT_W'(WEIGHT_ONE);
    end else if (item_p[RHO_STAGES].zero) begin
      weight = item_p[RHO_STAGES].eps;
    end else if (rho >= RHO_W'(WEIGHT_ONE)) begin
      weight = item_p[RHO_STAGES].eps > WEIGHT_W'(WEIGHT_ONE) ? item_p[RHO_STAGES].eps : WEIGHT_W'(WEIGHT_ONE);
    end else if (rho >= $signed({2'b00, item_p[RHO_STAGES].eps})) begin
      weight = WEIGHT_W'(rho);
    end else begin
      weight = item_p[RHO_STAGES].eps;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p[RHO_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    beam_p2   <= item_p[RHO_STAGES].beam;
    last_p2   <= item_p[RHO_STAGES].last;
    tag_p2    <= item_p[RHO_STAGES].tag;
    main_p2   <= item_p[RHO_STAGES].main;
    sample_p2 <= item_p[RHO_STAGES].sample;
    weight_p2 <= weight;
  end

  // Weighted main sum, sat32(rnd(M * weight, 15)). The multiplier adds the
  // rounding half along with its partial products.
  logic         [  MAIN_STAGES:1] valid_m;
  logic         [ BEAM_IDX_W-1:0] beam_m   [1:MAIN_STAGES];
  logic         [  MAIN_STAGES:1] last_m;
  kdb_out_tag_t                   tag_m    [1:MAIN_STAGES];
  logic         [  MAIN_STAGES:1] sample_m;
  logic signed  [   SCALED_W-1:0] scaled;
  logic signed  [   SCALED_W-1:0] rounded;

  kdb_split_mul #(
      .A_W        (WEIGHT_W),
      .B_W        (SUM_W),
      .A_SIGNED   (1'b0),
      .STAGES     (MAIN_STAGES),
      .ROUND_SHIFT(15)
  ) u_scaled (
      .clk(clk),
      .a_i(weight_p2),
      .b_i(main_p2),
      .p_o(scaled)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m <= '0;
    end else begin
      valid_m <= {valid_m[MAIN_STAGES-1:1], valid_p2};
    end
  end

  always_ff @(posedge clk) begin
    beam_m[1]   <= beam_p2;
    last_m[1]   <= last_p2;
    tag_m[1]    <= tag_p2;
    sample_m[1] <= sample_p2;
    for (int stage = 2; stage <= MAIN_STAGES; stage++) begin
      beam_m[stage]   <= beam_m[stage-1];
      last_m[stage]   <= last_m[stage-1];
      tag_m[stage]    <= tag_m[stage-1];
      sample_m[stage] <= sample_m[stage-1];
    end
  end

  // A weight of at most one cannot grow the sum, so the narrowing to 32 bits
  // needs no saturation. The eps field is limited to 32768 at the push.
  assign rounded = scaled >>> 15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_m[MAIN_STAGES];
    end
  end

  // A tick without a sample carries zero
  always_ff @(posedge clk) begin
    beam_o <= beam_m[MAIN_STAGES];
    last_o <= last_m[MAIN_STAGES];
    tag_o  <= tag_m[MAIN_STAGES];
    main_o <= sample_m[MAIN_STAGES] ? SUM_W'(rounded) : '0;
  end

`ifndef SYNTHESIS
  a_weight_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_p2 |-> weight_p2 <= WEIGHT_W'(WEIGHT_ONE))
  else $error("coherence weight above one");

  a_main_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_m[MAIN_STAGES] && sample_m[MAIN_STAGES] |-> rounded == SCALED_W'(signed'(SUM_W'(rounded))))
  else $error("weighted main sum out of range");

  a_roots_aligned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) root_valid == bb_valid)
  else $error("root pipelines out of step");

  // t stays within 2^17 because |S_AB| is at most sqrt(S_AA * S_BB)
  a_t_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_tmul[T_STAGES] && item_tmul[T_STAGES].sample && !item_tmul[T_STAGES].zero |-> t_full == PRODUCT_W'(T_W'(t_full)))
  else $error("coherence t out of range");

  a_rho_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_p[RHO_STAGES] && item_p[RHO_STAGES].sample && !item_p[RHO_STAGES].zero |-> (rho_product >>> 25) == (T_W + Q_W)'(rho))
  else $error("coherence rho out of range");
`endif

endmodule
