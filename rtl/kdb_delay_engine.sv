// Delay engine of one lane

module kdb_delay_engine
  import kdb_pkg::*;
#(
    parameter type req_t = kdb_tap_req_t,
    localparam int STEP_W = E_W + 2,
    localparam int LAMBDA_FRAC = 8,
    localparam int APER_LIM_W = IDX_W + LAMBDA_FRAC + 1,
    localparam int POS_EXT_W = POS_W + 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ctx_we_i,
    input  logic                            ctx_set_i,
    input  logic           [    SLOT_W-1:0] ctx_slot_i,
    input  kdb_ctx_const_t                  ctx_data_i,
    input  logic                            visit_i,
    input  logic           [    SLOT_W-1:0] visit_slot_i,
    input  logic                            visit_set_i,
    input  logic                            step_first_i,
    input  logic signed    [    STEP_W-1:0] step_common_i,
    input  logic           [   RECIP_W-1:0] visit_recip_i,
    input  logic           [APER_LIM_W-1:0] step_limit_i,
    input  logic signed    [ POS_EXT_W-1:0] pos_base_i,
    input  logic signed    [ POS_EXT_W-1:0] pos_lo_i,
    input  logic signed    [ POS_EXT_W-1:0] pos_hi_i,
    input  logic signed    [ POS_EXT_W-1:0] pos_min_i,
    input  logic signed    [ POS_EXT_W-1:0] pos_max_i,
    output req_t                            req_o,
    output logic                            clamp_o
);

  localparam int STEPS = 17;
  localparam int STEP_MIN = -8;
  localparam int MULT_W = D_W + 5;
  localparam int LAMBDA_W = 24;
  localparam int G_LO_W = FACE_W / 2;
  localparam int RECIP_PARTS = 4;
  localparam int RECIP_PART_W = RECIP_W / RECIP_PARTS;
  localparam int RECIP_HALF = RECIP_W / 2;
  localparam int WPART_W = LAMBDA_W + RECIP_PART_W + 1;
  localparam int WSUM_W = LAMBDA_W + RECIP_HALF + 1;
  localparam int WLO_W = WSUM_W - RECIP_HALF;
  localparam int WIN_SHIFT = 34;
  localparam int WSUM_SHIFT = WIN_SHIFT - RECIP_HALF;
  localparam int WIDX_W = WSUM_W - WSUM_SHIFT;

  // Two constant sets and the running state sit in flops, 3,616 bits a lane and about
  // 116 kbit over the 32 product lanes. Flops let setup write one set while the lane
  // reads the other in the same cycle.
  kdb_ctx_const_t              const_q  [    2] [SLOTS];
  logic           [   D_W-1:0] state_d_q[SLOTS];
  logic signed    [   E_W-1:0] state_e_q[SLOTS];
  logic signed    [FACE_W-1:0] state_g_q[SLOTS];

  always_ff @(posedge clk) begin
    if (ctx_we_i) begin
      const_q[ctx_set_i][ctx_slot_i] <= ctx_data_i;
    end
  end

  // Stage 1: read the visited context
  logic                          go_1;
  logic           [  SLOT_W-1:0] slot_1;
  kdb_ctx_const_t                const_1;
  logic           [     D_W-1:0] d_1;
  logic signed    [     E_W-1:0] e_1;
  logic signed    [  FACE_W-1:0] g_1;
  logic signed    [LAMBDA_W-1:0] lambda_1;
  logic           [ RECIP_W-1:0] recip_1;
  logic signed    [   LAT_W-1:0] lat_0;
  logic signed    [LAMBDA_W-1:0] lambda_0;

  // Saturate lambda to 24 bits. An active lambda is at most 256 n, below 2^22, and a
  // saturated one still gives an index beyond the table, so every index stays exact.
  localparam logic signed [LAT_W-1:0] LAMBDA_MAX = LAT_W'((1 <<< (LAMBDA_W - 1)) - 1);

  assign lat_0 = const_q[visit_set_i][visit_slot_i].lat;

  always_comb begin
    lambda_0 = LAMBDA_W'(lat_0);
    if (lat_0 > LAMBDA_MAX) begin
      lambda_0 = LAMBDA_W'(LAMBDA_MAX);
    end else if (lat_0 < -LAMBDA_MAX) begin
      lambda_0 = -LAMBDA_W'(LAMBDA_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_1 <= 1'b0;
    end else begin
      go_1 <= visit_i;
    end
  end

  always_ff @(posedge clk) begin
    slot_1   <= visit_slot_i;
    const_1  <= const_q[visit_set_i][visit_slot_i];
    d_1      <= state_d_q[visit_slot_i];
    e_1      <= state_e_q[visit_slot_i];
    g_1      <= state_g_q[visit_slot_i];
    lambda_1 <= lambda_0;
    recip_1  <= visit_recip_i;
  end

  // Stage 2: partial sums of every trial step, facing term, window products
  typedef struct packed {
    logic                  enabled;
    logic                  dax_b;
    logic                  ap_fixed;
    logic [WIN_IDX_W-1:0]  fixed_idx;
    logic [D_W-1:0]        d0;
    logic signed [E_W-1:0] e0;
  } late_t;

  logic                            go_2;
  logic                            first_2;
  logic        [       SLOT_W-1:0] slot_2;
  late_t                           late_2;
  logic signed [        GEO_W-1:0] alpha_2;
  logic signed [        LAT_W-1:0] limit_1;
  logic        [          D_W-1:0] d_2;
  logic signed [       STEP_W-1:0] sum_2;
  logic signed [       MULT_W-1:0] mult_2   [      STEPS];
  logic        [         G_LO_W:0] g_lo_2;
  logic        [FACE_W-G_LO_W-1:0] g_hi_2;
  logic signed [       FACE_W-1:0] beta_1;
  logic                            inside_2;
  logic signed [      WPART_W-1:0] wpart_2  [RECIP_PARTS];

  assign limit_1 = LAT_W'({1'b0, step_limit_i});
  assign beta_1  = FACE_W'(const_1.beta);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_2 <= 1'b0;
    end else begin
      go_2 <= go_1;
    end
  end

  always_ff @(posedge clk) begin
    first_2 <= step_first_i;
    slot_2 <= slot_1;
    late_2 <= '{
        enabled: const_1.enabled,
        dax_b: const_1.dax_b,
        ap_fixed: const_1.ap_fixed,
        fixed_idx: const_1.fixed_idx,
        d0: const_1.d0,
        e0: const_1.e0
    };
    alpha_2 <= const_1.alpha;
    d_2 <= d_1;
    sum_2 <= STEP_W'(e_1) + STEP_W'(const_1.a) + step_common_i;
    for (int k = 0; k < STEPS; k++) begin
      mult_2[k] <= MULT_W'(k + STEP_MIN) * $signed(MULT_W'(d_1)) +
          MULT_W'(((k + STEP_MIN) * (k + STEP_MIN - 1)) >>> 1);
    end
    // Facing sum in two halves, the carry is added in stage 3
    g_lo_2 <= (G_LO_W + 1)'(g_1[G_LO_W-1:0]) + (G_LO_W + 1)'(beta_1[G_LO_W-1:0]);
    g_hi_2 <= g_1[FACE_W-1:G_LO_W] + beta_1[FACE_W-1:G_LO_W];
    inside_2   <= const_1.ap_fixed ? const_1.fixed_active :
        const_1.lat <= limit_1 && const_1.lat >= -limit_1;
    // Window product in four parts, one for each byte of the reciprocal
    for (int k = 0; k < RECIP_PARTS; k++) begin
      wpart_2[k] <= lambda_1 * $signed({1'b0, recip_1[k*RECIP_PART_W+:RECIP_PART_W]});
    end
  end

  // Stage 3: trial errors and positions
  logic                     go_3;
  logic                     first_3;
  logic        [SLOT_W-1:0] slot_3;
  late_t                    late_3;
  logic signed [STEP_W-1:0] e_try_3   [STEPS];
  logic        [   D_W-1:0] d_try_3   [STEPS];
  logic                     nonpos_3  [STEPS];
  logic signed [FACE_W-1:0] g_3;
  logic                     inside_3;
  logic signed [WSUM_W-1:0] wsum_hi_3;
  logic signed [ WLO_W-1:0] wsum_lo_3;
  logic signed [FACE_W-1:0] g_sum_2;
  // The low half of lambda r_lo is rounded away and left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WSUM_W-1:0] wsum_lo_2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wsum_lo_2 = (WSUM_W'(wpart_2[1]) <<< RECIP_PART_W) + WSUM_W'(wpart_2[0]);

  assign g_sum_2   = {g_hi_2 + (FACE_W - G_LO_W)'(g_lo_2[G_LO_W]), g_lo_2[G_LO_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_3 <= 1'b0;
    end else begin
      go_3 <= go_2;
    end
  end

  always_ff @(posedge clk) begin
    first_3 <= first_2;
    slot_3  <= slot_2;
    late_3  <= late_2;
    for (int k = 0; k < STEPS; k++) begin
      e_try_3[k]  <= sum_2 - (STEP_W'(mult_2[k]) <<< 9);
      d_try_3[k]  <= d_2 + D_W'(k + STEP_MIN);
      nonpos_3[k] <= $signed(32'(d_2)) + (k + STEP_MIN) <= 0;
    end
    g_3       <= first_2 ? FACE_W'(alpha_2) <<< 1 : g_sum_2;
    inside_3  <= inside_2;
    // lambda r / 2^16 in two parts, lambda r_hi and lambda r_lo / 2^16 rounded down
    wsum_hi_3 <= (WSUM_W'(wpart_2[3]) <<< RECIP_PART_W) + WSUM_W'(wpart_2[2]);
    wsum_lo_3 <= WLO_W'(wsum_lo_2 >>> RECIP_HALF);
  end

  // Stage 4: pick the largest step that keeps E non-negative, update the state, sum the
  // window product
  logic        [$clog2(STEPS)-1:0] pick;
  logic        [          D_W-1:0] d_new;
  logic signed [          E_W-1:0] e_new;

  always_comb begin
    pick = '0;
    for (int k = 1; k < STEPS; k++) begin
      if (nonpos_3[k] || !e_try_3[k][STEP_W-1]) begin
        pick = ($clog2(STEPS))'(k);
      end
    end
    d_new = first_3 ? late_3.d0 : d_try_3[pick];
    e_new = first_3 ? late_3.e0 : E_W'(e_try_3[pick]);
  end

  always_ff @(posedge clk) begin
    if (go_3) begin
      state_d_q[slot_3] <= d_new;
      state_e_q[slot_3] <= e_new;
      state_g_q[slot_3] <= g_3;
    end
  end

  logic                        go_4;
  logic                        first_4;
  logic        [   SLOT_W-1:0] slot_4;
  logic        [      D_W-1:0] d_4;
  logic signed [      E_W-1:0] e_4;
  logic                        limited_4;
  logic                        dax_b_4;
  logic                        otherwise_4;
  logic                        ap_fixed_4;
  logic        [WIN_IDX_W-1:0] fixed_idx_4;
  logic signed [   WSUM_W-1:0] wsum_4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_4 <= 1'b0;
    end else begin
      go_4 <= go_3;
    end
  end

  always_ff @(posedge clk) begin
    first_4     <= first_3;
    slot_4      <= slot_3;
    d_4         <= d_new;
    e_4         <= e_new;
    limited_4   <= !first_3 && (pick == '0 || pick == ($clog2(STEPS))'(STEPS - 1));
    dax_b_4     <= late_3.dax_b;
    otherwise_4 <= late_3.enabled && inside_3 && g_3 > 0;
    ap_fixed_4  <= late_3.ap_fixed;
    fixed_idx_4 <= late_3.fixed_idx;
    wsum_4      <= wsum_hi_3 + WSUM_W'(wsum_lo_3);
  end

  // Stage 5: position, window test and window index
  logic                        go_5;
  logic        [   SLOT_W-1:0] slot_5;
  logic                        first_5;
  logic signed [POS_EXT_W-1:0] pos_5;
  logic signed [POS_EXT_W-1:0] lo_5;
  logic signed [POS_EXT_W-1:0] hi_5;
  logic                        under_5;
  logic                        over_5;
  logic                        dax_b_5;
  logic                        otherwise_5;
  logic        [WIN_IDX_W-1:0] w_5;
  logic signed [POS_EXT_W-1:0] d_ext_4;
  logic signed [   WIDX_W-1:0] w_shift_4;
  logic        [WIN_IDX_W-1:0] w_new_4;

  assign d_ext_4 = POS_EXT_W'(d_4);

  // Window index, floor(lambda r / 2^34) + 64 clamped to the table
  always_comb begin
    w_shift_4 = WIDX_W'(wsum_4 >>> WSUM_SHIFT) + WIDX_W'(64);
    if (ap_fixed_4) begin
      w_new_4 = fixed_idx_4;
    end else if (w_shift_4 < 0) begin
      w_new_4 = '0;
    end else if (w_shift_4 > WIDX_W'(WIN_ENTRIES - 1)) begin
      w_new_4 = WIN_IDX_W'(WIN_ENTRIES - 1);
    end else begin
      w_new_4 = WIN_IDX_W'(w_shift_4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_5 <= 1'b0;
    end else begin
      go_5 <= go_4;
    end
  end

  always_ff @(posedge clk) begin
    slot_5      <= slot_4;
    first_5     <= first_4;
    pos_5       <= pos_base_i + d_ext_4;
    lo_5        <= pos_min_i;
    hi_5        <= pos_max_i;
    under_5     <= d_ext_4 < pos_lo_i;
    over_5      <= d_ext_4 > pos_hi_i;
    dax_b_5     <= dax_b_4;
    otherwise_5 <= otherwise_4;
    w_5         <= w_new_4;
  end

  // Stage 6: clamp and request
  logic signed [POS_EXT_W-1:0] pos_c;
  logic                        clamped;

  assign clamped = under_5 || over_5;
  assign pos_c   = under_5 ? lo_5 : over_5 ? hi_5 : pos_5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_o   <= '0;
      clamp_o <= 1'b0;
    end else begin
      req_o.valid   <= go_5;
      req_o.tap0    <= TAP_W'(pos_c >>> POS_FRAC) - 1'b1;
      req_o.phase   <= pos_c[POS_FRAC-1:0];
      req_o.active  <= otherwise_5 && !clamped;
      req_o.win_idx <= w_5;
      req_o.dax_b   <= dax_b_5;
      clamp_o       <= go_5 && otherwise_5 && clamped;
    end
  end

`ifndef SYNTHESIS
  // Shadow of the last clamped position of every slot
  logic signed [POS_EXT_W-1:0] shadow_pos[SLOTS];
  logic                        shadow_ok [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) shadow_ok[s] <= 1'b0;
    end else if (go_5) begin
      shadow_pos[slot_5] <= pos_c;
      shadow_ok[slot_5]  <= 1'b1;
    end
  end

  a_monotone :
  assert property (@(posedge clk) disable iff (!rst_n)
      go_5 && !first_5 && shadow_ok[slot_5] |-> pos_c >= shadow_pos[slot_5])
  else $error("read position of slot %0d went back", slot_5);

  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      go_5 && !first_5 && shadow_ok[slot_5] |-> pos_c - shadow_pos[slot_5] <= 16)
  else $error("read position of slot %0d advanced more than one sample", slot_5);

  a_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) go_5 |-> pos_c >= lo_5 && pos_c <= hi_5)
  else $error("clamped position outside the buffer window");

  a_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
      go_4 && !first_4 && !limited_4 |->
      (d_4 == '0 ? e_4 < 0 : (e_4 >= 0 && e_4 < $signed(
      E_W'({d_4, 9'b0})
  ))))
  else $error("delay error term out of range after an update");

  a_write_not_visited :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_we_i && visit_i |-> ctx_set_i != visit_set_i)
  else $error("context write into the set in use");
`endif

endmodule
