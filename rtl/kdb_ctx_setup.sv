// Per-line context setup

module kdb_ctx_setup
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic           [1:0] position,
    input  kdb_setup_req_t       setup_req_i,
    output kdb_setup_rsp_t       setup_rsp_o,
    input  kdb_tab_req_t         tab_req_i,
    output kdb_tab_rsp_t         tab_rsp_o,
    output kdb_ctx_wr_t          ctx_wr_o
);

  localparam int LANES = CFG.channels * CFG.beams / SLOTS;
  localparam int CONTEXTS = LANES * SLOTS;
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int CHAN_W = $clog2(CFG.channels);
  localparam int BEAM_SHIFT = $clog2(CFG.beams);
  localparam int ELEM_WORDS = 4;
  localparam int DIFF_W = 33;
  localparam int SCALE_W = 33;
  localparam int DX_W = 33;
  localparam int TRIG_W = 32;
  localparam int LRAW_W = 36;
  localparam int APER_W = 33;
  localparam int ROOT_IN_W = C_W - 6;
  localparam int ROOT_W = ROOT_IN_W / 2;
  localparam int ODD_W = ROOT_W + 1;
  localparam int ROT_W = DX_W + TRIG_W;
  localparam int SQ_W = 2 * DX_W + 1;
  localparam int APROD_W = LRAW_W + APER_W;

  // Fraction bits that each rounding drops
  localparam int BETA_CUT = 44;
  localparam int DX_CUT = 33;
  localparam int ROT_CUT = 30;
  localparam int SQ_CUT = 16;
  localparam int LAMBDA_CUT = 18;
  localparam int NU_CUT = 41;
  localparam int BETA_RAW_W = 2 * TRIG_W + 1 - BETA_CUT;
  localparam int LAMBDA_RAW_W = APROD_W - LAMBDA_CUT;
  localparam int NU_INDEX_W = APROD_W - NU_CUT;

  // Pipeline stage of each step, counted from issue
  localparam int MUL_LAT = 5;
  localparam int ST_BETA = 1 + MUL_LAT;
  localparam int ST_DX = 2 + MUL_LAT;
  localparam int ST_GEO = ST_DX + MUL_LAT;
  localparam int ST_ROOT_IN = ST_GEO + 1;
  localparam int ST_APER = ST_GEO + MUL_LAT;
  localparam int ST_LAMBDA = ST_APER + 1;
  localparam int ST_ROOT = ST_ROOT_IN + ROOT_W;
  localparam int ST_E0 = ST_ROOT + 1 + MUL_LAT;
  localparam int LAT = ST_E0 + 2;

  typedef struct packed {
    logic [4:0]               lane;
    logic [SLOT_W-1:0]        slot;
    logic [BEAM_W-1:0]        beam;
    logic                     enabled;
    logic                     dax_b;
    logic signed [31:0]       nx;
    logic signed [31:0]       nz;
    logic signed [BETA_W-1:0] beta;
    logic signed [GEO_W-1:0]  a;
    logic signed [GEO_W-1:0]  alpha;
    logic [C_W-1:0]           c;
    logic signed [LAT_W-1:0]  lat;
    logic                     fixed_active;
    logic [WIN_IDX_W-1:0]     fixed_idx;
    logic [D_W-1:0]           d0;
  } side_t;

  // Element table
  logic [CFG.channels-1:0][ELEM_WORDS-1:0][31:0] elem_q;
  logic [APB_DW-1:0] rdata_q;
  logic tab_hit;
  logic [9:0] tab_entry;
  logic [1:0] tab_word;

  assign tab_hit   = tab_req_i.valid && tab_req_i.table_sel == TAB_ELEM;
  assign tab_entry = tab_req_i.index >> 2;
  assign tab_word  = tab_req_i.index[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elem_q  <= '0;
      rdata_q <= '0;
    end else if (tab_hit) begin
      if (tab_req_i.write) begin
        if (tab_entry < 10'(CFG.channels)) begin
          elem_q[tab_entry[CHAN_W-1:0]][tab_word] <= tab_req_i.wdata;
        end
      end else if (tab_entry < 10'(CFG.channels)) begin
        rdata_q <= elem_q[tab_entry[CHAN_W-1:0]][tab_word];
      end else begin
        rdata_q <= '0;
      end
    end
  end

  assign tab_rsp_o.rdata = rdata_q;

  // Request capture and context issue
  typedef struct packed {
    logic signed [31:0] origin_x;
    logic signed [31:0] origin_z;
    logic signed [31:0] dir_sin;
    logic signed [31:0] dir_cos;
  } beam_geo_t;

  typedef struct packed {
    logic [2:0]                beams;
    logic                      ap_mode;
    logic [2:0]                dax_log2g;
    logic [31:0]               scale;
    beam_geo_t [MAX_BEAMS-1:0] beam;
  } setup_desc_t;

  setup_desc_t desc_q;
  logic [APER_W-1:0] aper_factor_req;
  logic [APER_W-1:0] aper_factor_q;

  // Aperture factor, chosen once per request
  assign aper_factor_req = setup_req_i.desc.ap_mode ? {1'b0, setup_req_i.desc.inv_aperture} :
      APER_W'({1'b0, setup_req_i.desc.fnum});
  logic set_q;
  logic issuing;
  logic [CTX_W-1:0] issue_ctx;
  logic [15:0] elapsed;

  always_ff @(posedge clk) begin
    if (setup_req_i.valid) begin
      desc_q.beams <= setup_req_i.desc.beams;
      desc_q.ap_mode <= setup_req_i.desc.ap_mode;
      desc_q.dax_log2g <= setup_req_i.desc.dax_log2g;
      desc_q.scale <= setup_req_i.desc.scale;
      aper_factor_q <= aper_factor_req;
      for (int b = 0; b < MAX_BEAMS; b++) begin
        desc_q.beam[b].origin_x <= setup_req_i.desc.beam[b].origin_x;
        desc_q.beam[b].origin_z <= setup_req_i.desc.beam[b].origin_z;
        desc_q.beam[b].dir_sin  <= setup_req_i.desc.beam[b].dir_sin;
        desc_q.beam[b].dir_cos  <= setup_req_i.desc.beam[b].dir_cos;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q     <= 1'b0;
      issuing   <= 1'b0;
      issue_ctx <= '0;
      elapsed   <= '0;
    end else if (setup_req_i.valid) begin
      set_q     <= setup_req_i.set_sel;
      issuing   <= 1'b1;
      issue_ctx <= '0;
      elapsed   <= 16'd1;
    end else begin
      if (issuing) begin
        issue_ctx <= issue_ctx + 1'b1;
        if (issue_ctx == CTX_W'(CONTEXTS - 1)) begin
          issuing <= 1'b0;
        end
      end
      if (elapsed != '1) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

  // Map the context to its element and beam
  logic [4:0] issue_lane;
  logic [SLOT_W-1:0] issue_slot;
  logic [CHAN_W-1:0] issue_chan;
  logic [BEAM_W-1:0] issue_beam;
  logic [7:0] global_elem;

  assign issue_lane = 5'(issue_ctx >> SLOT_W);
  assign issue_slot = issue_ctx[SLOT_W-1:0];
  assign issue_chan  = CHAN_W'((8'(issue_lane) << (SLOT_W - BEAM_SHIFT)) | 8'(issue_slot >> BEAM_SHIFT));
  assign issue_beam = BEAM_W'(issue_slot & SLOT_W'(CFG.beams - 1));
  assign global_elem = 8'(position) * 8'(CFG.channels) + 8'(issue_chan);

  // Valid chain, cleared when a new request abandons the running one
  logic valid_q[1:LAT];
  side_t side_issue;
  side_t side_q[1:LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= LAT; k++) valid_q[k] <= 1'b0;
    end else if (setup_req_i.valid) begin
      for (int k = 1; k <= LAT; k++) valid_q[k] <= 1'b0;
    end else begin
      valid_q[1] <= issuing;
      for (int k = 1; k < LAT; k++) valid_q[k+1] <= valid_q[k];
    end
  end

  // Stage 1: element, origin and direction
  logic signed [31:0] elem_x_q;
  logic signed [31:0] elem_z_q;
  logic signed [31:0] origin_x_q;
  logic signed [31:0] origin_z_q;

  always_comb begin
    side_issue         = '0;
    side_issue.lane    = issue_lane;
    side_issue.slot    = issue_slot;
    side_issue.beam    = issue_beam;
    side_issue.enabled = 3'(issue_beam) < desc_q.beams;
    side_issue.dax_b   = global_elem[desc_q.dax_log2g];
    side_issue.nx      = elem_q[issue_chan][2];
    side_issue.nz      = elem_q[issue_chan][3];
  end

  logic signed [TRIG_W-1:0] sin_s1;
  logic signed [TRIG_W-1:0] cos_s1;

  always_ff @(posedge clk) begin
    elem_x_q   <= elem_q[issue_chan][0];
    elem_z_q   <= elem_q[issue_chan][1];
    origin_x_q <= desc_q.beam[issue_beam].origin_x;
    origin_z_q <= desc_q.beam[issue_beam].origin_z;
    sin_s1     <= desc_q.beam[issue_beam].dir_sin;
    cos_s1     <= desc_q.beam[issue_beam].dir_cos;
  end

  // Stage 2: exact offset from the element to the origin
  logic signed [DIFF_W-1:0] diff_x_q;
  logic signed [DIFF_W-1:0] diff_z_q;

  always_ff @(posedge clk) begin
    diff_x_q <= DIFF_W'(origin_x_q) - DIFF_W'(elem_x_q);
    diff_z_q <= DIFF_W'(origin_z_q) - DIFF_W'(elem_z_q);
  end

  // Beta from stage 1, scaled offsets from stage 2, each rounded inside its product
  // The rounded-away fraction bits of these results are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*TRIG_W:0] beta_sum;
  logic signed [DIFF_W+SCALE_W-1:0] prod_scale_x;
  logic signed [DIFF_W+SCALE_W-1:0] prod_scale_z;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SCALE_W-1:0] scale;

  assign scale = {1'b0, desc_q.scale};

  kdb_setup_mul #(
      .A_W  (TRIG_W),
      .B_W  (32),
      .PAIRS(2),
      .ROUND(BETA_CUT)
  ) u_dot_beta (
      .clk(clk),
      .a_i({cos_s1, sin_s1}),
      .b_i({side_q[1].nz, side_q[1].nx}),
      .p_o(beta_sum)
  );

  kdb_setup_mul #(
      .A_W  (DIFF_W),
      .B_W  (SCALE_W),
      .ROUND(DX_CUT)
  ) u_mul_scale_x (
      .clk(clk),
      .a_i(diff_x_q),
      .b_i(scale),
      .p_o(prod_scale_x)
  );

  kdb_setup_mul #(
      .A_W  (DIFF_W),
      .B_W  (SCALE_W),
      .ROUND(DX_CUT)
  ) u_mul_scale_z (
      .clk(clk),
      .a_i(diff_z_q),
      .b_i(scale),
      .p_o(prod_scale_z)
  );

  logic signed [BETA_RAW_W-1:0] beta_raw;
  logic signed [BETA_W-1:0] beta_sat;

  assign beta_raw = beta_sum[2*TRIG_W:BETA_CUT];

  localparam logic signed [BETA_RAW_W-1:0] BETA_MAX = BETA_RAW_W'((1 <<< (BETA_W - 1)) - 1);
  localparam logic signed [BETA_RAW_W-1:0] BETA_MIN = -BETA_RAW_W'(1 <<< (BETA_W - 1));

  always_comb begin
    beta_sat = BETA_W'(beta_raw);
    if (beta_raw > BETA_MAX) begin
      beta_sat = BETA_W'(BETA_MAX);
    end else if (beta_raw < BETA_MIN) begin
      beta_sat = BETA_W'(BETA_MIN);
    end
  end

  // dx and dz are the top bits of the rounded products
  logic signed [DX_W-1:0] dx;
  logic signed [DX_W-1:0] dz;

  assign dx = prod_scale_x[DIFF_W+SCALE_W-1:DX_CUT];
  assign dz = prod_scale_z[DIFF_W+SCALE_W-1:DX_CUT];

  // Rotation, normal and square sums, rounded inside the dot products
  logic signed [TRIG_W-1:0] sin_rot;
  logic signed [TRIG_W-1:0] cos_rot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ROT_W:0] a_sum;
  logic signed [ROT_W:0] lat_sum;
  logic signed [ROT_W:0] alpha_sum;
  logic signed [SQ_W-1:0] c_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    sin_rot <= desc_q.beam[side_q[ST_DX-1].beam].dir_sin;
    cos_rot <= desc_q.beam[side_q[ST_DX-1].beam].dir_cos;
  end

  kdb_setup_mul #(
      .A_W  (DX_W),
      .B_W  (TRIG_W),
      .PAIRS(2),
      .ROUND(ROT_CUT)
  ) u_dot_a (
      .clk(clk),
      .a_i({dz, dx}),
      .b_i({cos_rot, sin_rot}),
      .p_o(a_sum)
  );

  kdb_setup_mul #(
      .A_W  (DX_W),
      .B_W  (TRIG_W),
      .PAIRS(2),
      .SUB  (1'b1),
      .ROUND(ROT_CUT)
  ) u_dot_lat (
      .clk(clk),
      .a_i({dx, dz}),
      .b_i({cos_rot, sin_rot}),
      .p_o(lat_sum)
  );

  kdb_setup_mul #(
      .A_W  (DX_W),
      .B_W  (TRIG_W),
      .PAIRS(2),
      .ROUND(ROT_CUT)
  ) u_dot_alpha (
      .clk(clk),
      .a_i({dz, dx}),
      .b_i({side_q[ST_DX].nz, side_q[ST_DX].nx}),
      .p_o(alpha_sum)
  );

  kdb_setup_mul #(
      .A_W  (DX_W),
      .B_W  (DX_W),
      .PAIRS(2),
      .ROUND(SQ_CUT)
  ) u_dot_c (
      .clk(clk),
      .a_i({dz, dx}),
      .b_i({dz, dx}),
      .p_o(c_sum)
  );

  // Saturate a, alpha and c, and start the aperture product
  logic signed [LRAW_W-1:0] a_raw;
  logic signed [LRAW_W-1:0] lat_raw;
  logic signed [LRAW_W-1:0] alpha_raw;
  logic [SQ_W-SQ_CUT-1:0] c_raw;
  logic signed [GEO_W-1:0] a_sat;
  logic signed [GEO_W-1:0] alpha_sat;
  logic [C_W-1:0] c_sat;

  assign a_raw     = a_sum[ROT_W:ROT_CUT];
  assign lat_raw   = lat_sum[ROT_W:ROT_CUT];
  assign alpha_raw = alpha_sum[ROT_W:ROT_CUT];
  assign c_raw     = c_sum[SQ_W-1:SQ_CUT];

  localparam logic signed [LRAW_W-1:0] GEO_MAX = LRAW_W'((64'sd1 <<< (GEO_W - 1)) - 64'sd1);
  localparam logic signed [LRAW_W-1:0] GEO_MIN = -LRAW_W'(64'sd1 <<< (GEO_W - 1));

  always_comb begin
    a_sat = GEO_W'(a_raw);
    if (a_raw > GEO_MAX) begin
      a_sat = GEO_W'(GEO_MAX);
    end else if (a_raw < GEO_MIN) begin
      a_sat = GEO_W'(GEO_MIN);
    end

    alpha_sat = GEO_W'(alpha_raw);
    if (alpha_raw > GEO_MAX) begin
      alpha_sat = GEO_W'(GEO_MAX);
    end else if (alpha_raw < GEO_MIN) begin
      alpha_sat = GEO_W'(GEO_MIN);
    end

    c_sat = (|c_raw[SQ_W-SQ_CUT-1:C_W]) ? '1 : c_raw[C_W-1:0];
  end

  // The aperture product carries the rounding of lambda, which the fixed window
  // index takes back out
  logic signed [APROD_W-1:0] prod_aper;

  kdb_setup_mul #(
      .A_W  (LRAW_W),
      .B_W  (APER_W),
      .ROUND(LAMBDA_CUT)
  ) u_mul_aper (
      .clk(clk),
      .a_i(lat_raw),
      .b_i(aper_factor_q),
      .p_o(prod_aper)
  );

  // Register lambda and the fixed window index, then saturate and clamp them
  localparam logic signed [APROD_W-1:0] NU_HALF = APROD_W'(1) <<< (LAMBDA_CUT - 1);
  localparam logic signed [APROD_W-1:0] NU_EDGE = APROD_W'(1) <<< 47;

  logic signed [LAMBDA_RAW_W-1:0] lambda_raw_q;
  logic signed [NU_INDEX_W-1:0] nu_index_q;
  logic nu_inside_q;
  logic nu_below;
  logic signed [LAT_W-1:0] lambda_sat;
  logic [WIN_IDX_W-1:0] nu_idx;

  assign nu_below = prod_aper[NU_CUT-1:LAMBDA_CUT-1] == '0;

  always_ff @(posedge clk) begin
    lambda_raw_q <= prod_aper[APROD_W-1:LAMBDA_CUT];
    nu_index_q   <= prod_aper[APROD_W-1:NU_CUT] + NU_INDEX_W'(nu_below ? WIN_ENTRIES / 2 - 1 : WIN_ENTRIES / 2);
    nu_inside_q  <= prod_aper <= NU_EDGE + NU_HALF && prod_aper >= NU_HALF - NU_EDGE;
  end

  localparam logic signed [LAMBDA_RAW_W-1:0] LAMBDA_MAX = LAMBDA_RAW_W'((64'sd1 <<< (LAT_W - 1)) - 64'sd1);
  localparam logic signed [LAMBDA_RAW_W-1:0] LAMBDA_MIN = -LAMBDA_RAW_W'(64'sd1 <<< (LAT_W - 1));

  always_comb begin
    lambda_sat = LAT_W'(lambda_raw_q);
    if (lambda_raw_q > LAMBDA_MAX) begin
      lambda_sat = LAT_W'(LAMBDA_MAX);
    end else if (lambda_raw_q < LAMBDA_MIN) begin
      lambda_sat = LAT_W'(LAMBDA_MIN);
    end

    if (nu_index_q < 0) begin
      nu_idx = '0;
    end else if (nu_index_q > NU_INDEX_W'(WIN_ENTRIES - 1)) begin
      nu_idx = WIN_IDX_W'(WIN_ENTRIES - 1);
    end else begin
      nu_idx = WIN_IDX_W'(nu_index_q);
    end
  end

  // Square root of c / 64 for D0
  logic [ROOT_IN_W-1:0] root_in;
  logic [ROOT_W-1:0] root;

  assign root_in = side_q[ST_ROOT_IN].c[C_W-1:6];

  kdb_isqrt #(
      .IN_W(ROOT_IN_W)
  ) u_isqrt (
      .clk       (clk),
      .radicand_i(root_in),
      .root_o    (root)
  );

  // D0 rounds 16 d half up, and 2 D0 - 1 is the odd integer at or below the root
  logic signed [ODD_W-1:0] odd_q;
  logic [ROOT_W:0] d0_full;
  logic signed [2*ODD_W-1:0] odd_sq;

  assign d0_full = ({1'b0, root} + 1'b1) >> 1;

  always_ff @(posedge clk) begin
    odd_q <= root[0] ? ODD_W'(root) : ODD_W'(root) - 1'b1;
  end

  kdb_setup_mul #(
      .A_W(ODD_W),
      .B_W(ODD_W)
  ) u_mul_odd (
      .clk(clk),
      .a_i(odd_q),
      .b_i(odd_q),
      .p_o(odd_sq)
  );

  // E0 = c - 64 odd^2, low half with its borrow first
  localparam int E0_W = C_W + 2;
  localparam int E0_LOW_W = E0_W / 2;

  logic [E0_W-1:0] c_ext;
  logic [E0_W-1:0] odd_sq_ext;
  logic [E0_LOW_W:0] e0_low_q;
  logic [E0_W-E0_LOW_W-1:0] e0_high_q;
  logic signed [E0_W-1:0] e0_q;

  assign c_ext      = E0_W'({1'b0, side_q[ST_E0].c});
  assign odd_sq_ext = E0_W'(odd_sq) << 6;

  always_ff @(posedge clk) begin
    e0_low_q  <= {1'b0, c_ext[E0_LOW_W-1:0]} - {1'b0, odd_sq_ext[E0_LOW_W-1:0]};
    e0_high_q <= c_ext[E0_W-1:E0_LOW_W] - odd_sq_ext[E0_W-1:E0_LOW_W];
  end

  always_ff @(posedge clk) begin
    e0_q <= {e0_high_q - (E0_W - E0_LOW_W)'(e0_low_q[E0_LOW_W]), e0_low_q[E0_LOW_W-1:0]};
  end

  // Sideband and late results along the pipeline
  always_ff @(posedge clk) begin
    side_q[1] <= side_issue;
    for (int k = 1; k < LAT; k++) side_q[k+1] <= side_q[k];

    side_q[ST_BETA+1].beta         <= beta_sat;

    side_q[ST_GEO+1].a             <= a_sat;
    side_q[ST_GEO+1].alpha         <= alpha_sat;
    side_q[ST_GEO+1].c             <= c_sat;

    side_q[ST_LAMBDA+1].lat          <= desc_q.ap_mode ? '0 : lambda_sat;
    side_q[ST_LAMBDA+1].fixed_active <= desc_q.ap_mode && nu_inside_q;
    side_q[ST_LAMBDA+1].fixed_idx    <= desc_q.ap_mode ? nu_idx : '0;

    side_q[ST_ROOT+1].d0           <= ((d0_full >> D_W) != '0) ? '1 : D_W'(d0_full);
  end

  // Write the context
  logic last_ctx;

  assign last_ctx = side_q[LAT].lane == 5'(LANES - 1) && side_q[LAT].slot == SLOT_W'(SLOTS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_o    <= '0;
      setup_rsp_o <= '0;
    end else begin
      ctx_wr_o.valid             <= valid_q[LAT] && !setup_req_i.valid;
      ctx_wr_o.set_sel           <= set_q;
      ctx_wr_o.lane              <= side_q[LAT].lane;
      ctx_wr_o.slot              <= side_q[LAT].slot;
      ctx_wr_o.data.enabled      <= side_q[LAT].enabled;
      ctx_wr_o.data.dax_b        <= side_q[LAT].dax_b;
      ctx_wr_o.data.ap_fixed     <= desc_q.ap_mode;
      ctx_wr_o.data.fixed_active <= side_q[LAT].fixed_active;
      ctx_wr_o.data.fixed_idx    <= side_q[LAT].fixed_idx;
      ctx_wr_o.data.a            <= side_q[LAT].a;
      ctx_wr_o.data.lat          <= side_q[LAT].lat;
      ctx_wr_o.data.alpha        <= side_q[LAT].alpha;
      ctx_wr_o.data.beta         <= side_q[LAT].beta;
      ctx_wr_o.data.d0           <= side_q[LAT].d0;
      ctx_wr_o.data.e0           <= E_W'(e0_q);
      setup_rsp_o.done           <= valid_q[LAT] && last_ctx && !setup_req_i.valid;
      setup_rsp_o.set_sel        <= set_q;
      if (valid_q[LAT] && last_ctx) begin
        setup_rsp_o.cycles <= elapsed + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_ctx_wr_lane :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ctx_wr_o.valid |-> int'(ctx_wr_o.lane) < LANES)
  else $error("context write to a lane that does not exist");

  a_done_with_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) setup_rsp_o.done |-> ctx_wr_o.valid)
  else $error("setup done without its last context write");

  a_setup_in_time :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      setup_rsp_o.done |-> setup_rsp_o.cycles < 16'd700)
  else $error("setup took %0d cycles", setup_rsp_o.cycles);

  // Check the root where it is used, because the root pipeline carries no valid
  localparam int ROOT_CHECK_W = 2 * ROOT_W + 2;
  logic [ROOT_CHECK_W-1:0] root_radicand;
  logic [ROOT_CHECK_W-1:0] root_low_square;
  logic [ROOT_CHECK_W-1:0] root_high_square;

  assign root_radicand    = ROOT_CHECK_W'(side_q[ST_ROOT].c[C_W-1:6]);
  assign root_low_square  = ROOT_CHECK_W'(root) * ROOT_CHECK_W'(root);
  assign root_high_square = (ROOT_CHECK_W'(root) + 1'b1) * (ROOT_CHECK_W'(root) + 1'b1);

  a_root_exact :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_q[ST_ROOT] |-> root_low_square <= root_radicand && root_radicand < root_high_square)
  else $error("square root of the distance term is not exact");

  a_d0_rounds :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_q[LAT] && side_q[LAT].d0 != '0 |-> e0_q >= 0)
  else $error("E0 negative with D0 above zero");
`endif

endmodule
