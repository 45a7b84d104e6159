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

  // Pipeline stage of each step, counted from issue
  localparam int MUL_LAT = 3;
  localparam int ST_BETA = 1 + MUL_LAT;
  localparam int ST_DX = 2 + MUL_LAT;
  localparam int ST_GEO = ST_DX + 1 + MUL_LAT;
  localparam int ST_SAT = ST_GEO + 2;
  localparam int ST_ROOT_IN = ST_SAT + 1;
  localparam int ST_APER = ST_SAT + MUL_LAT;
  localparam int ST_ROOT = ST_ROOT_IN + ROOT_W;
  localparam int ST_E0 = ST_ROOT + 1 + MUL_LAT;
  localparam int LAT = ST_E0 + 1;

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
  assign global_elem = {position, 6'(issue_chan)};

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

  // Beam-normal products from stage 1, scale products from stage 2
  logic signed [2*TRIG_W-1:0] prod_sin_nx;
  logic signed [2*TRIG_W-1:0] prod_cos_nz;
  logic signed [SCALE_W-1:0] scale;
  logic signed [DIFF_W+SCALE_W-1:0] prod_scale_x;
  logic signed [DIFF_W+SCALE_W-1:0] prod_scale_z;

  assign scale = {1'b0, desc_q.scale};

  kdb_setup_mul #(
      .A_W(TRIG_W),
      .B_W(32)
  ) u_mul_sin_nx (
      .clk(clk),
      .a_i(sin_s1),
      .b_i(side_q[1].nx),
      .p_o(prod_sin_nx)
  );

  kdb_setup_mul #(
      .A_W(TRIG_W),
      .B_W(32)
  ) u_mul_cos_nz (
      .clk(clk),
      .a_i(cos_s1),
      .b_i(side_q[1].nz),
      .p_o(prod_cos_nz)
  );

  kdb_setup_mul #(
      .A_W(DIFF_W),
      .B_W(SCALE_W)
  ) u_mul_scale_x (
      .clk(clk),
      .a_i(diff_x_q),
      .b_i(scale),
      .p_o(prod_scale_x)
  );

  kdb_setup_mul #(
      .A_W(DIFF_W),
      .B_W(SCALE_W)
  ) u_mul_scale_z (
      .clk(clk),
      .a_i(diff_z_q),
      .b_i(scale),
      .p_o(prod_scale_z)
  );

  // Stage 4: beta, stage 5: dx and dz
  // The rounded-away fraction bits of these sums are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*TRIG_W:0] beta_sum;
  logic signed [2*TRIG_W-44:0] beta_raw;
  logic signed [DIFF_W+SCALE_W:0] dx_sum;
  logic signed [DIFF_W+SCALE_W:0] dz_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [DX_W-1:0] dx_q;
  logic signed [DX_W-1:0] dz_q;

  assign beta_sum = (2 * TRIG_W + 1)'(prod_sin_nx) + (2 * TRIG_W + 1)'(prod_cos_nz)
                  + (2 * TRIG_W + 1)'(64'sd1 <<< 43);
  assign beta_raw = beta_sum[2*TRIG_W:44];

  localparam logic signed [2*TRIG_W-44:0] BETA_MAX = (2 * TRIG_W - 43)'((1 <<< (BETA_W - 1)) - 1);
  localparam logic signed [2*TRIG_W-44:0] BETA_MIN = -(2 * TRIG_W - 43)'(1 <<< (BETA_W - 1));

  logic signed [BETA_W-1:0] beta_sat;

  always_comb begin
    beta_sat = BETA_W'(beta_raw);
    if (beta_raw > BETA_MAX) begin
      beta_sat = BETA_W'(BETA_MAX);
    end else if (beta_raw < BETA_MIN) begin
      beta_sat = BETA_W'(BETA_MIN);
    end
  end
  assign dx_sum = (DIFF_W + SCALE_W + 1)'(prod_scale_x) + (DIFF_W + SCALE_W + 1)'(65'sd1 <<< 32);
  assign dz_sum = (DIFF_W + SCALE_W + 1)'(prod_scale_z) + (DIFF_W + SCALE_W + 1)'(65'sd1 <<< 32);

  always_ff @(posedge clk) begin
    dx_q <= DX_W'(dx_sum >>> 33);
    dz_q <= DX_W'(dz_sum >>> 33);
  end

  // Stages 6 to 8: rotation, normal and square products
  logic signed [TRIG_W-1:0] sin_s6;
  logic signed [TRIG_W-1:0] cos_s6;
  logic signed [DX_W+TRIG_W-1:0] prod_dx_sin;
  logic signed [DX_W+TRIG_W-1:0] prod_dz_cos;
  logic signed [DX_W+TRIG_W-1:0] prod_dz_sin;
  logic signed [DX_W+TRIG_W-1:0] prod_dx_cos;
  logic signed [DX_W+TRIG_W-1:0] prod_dx_nx;
  logic signed [DX_W+TRIG_W-1:0] prod_dz_nz;
  logic signed [2*DX_W-1:0] prod_dx_dx;
  logic signed [2*DX_W-1:0] prod_dz_dz;

  always_ff @(posedge clk) begin
    sin_s6 <= desc_q.beam[side_q[ST_DX].beam].dir_sin;
    cos_s6 <= desc_q.beam[side_q[ST_DX].beam].dir_cos;
  end

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(TRIG_W)
  ) u_mul_dx_sin (
      .clk(clk),
      .a_i(dx_q),
      .b_i(sin_s6),
      .p_o(prod_dx_sin)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(TRIG_W)
  ) u_mul_dz_cos (
      .clk(clk),
      .a_i(dz_q),
      .b_i(cos_s6),
      .p_o(prod_dz_cos)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(TRIG_W)
  ) u_mul_dz_sin (
      .clk(clk),
      .a_i(dz_q),
      .b_i(sin_s6),
      .p_o(prod_dz_sin)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(TRIG_W)
  ) u_mul_dx_cos (
      .clk(clk),
      .a_i(dx_q),
      .b_i(cos_s6),
      .p_o(prod_dx_cos)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(TRIG_W)
  ) u_mul_dx_nx (
      .clk(clk),
      .a_i(dx_q),
      .b_i(side_q[ST_DX+1].nx),
      .p_o(prod_dx_nx)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(TRIG_W)
  ) u_mul_dz_nz (
      .clk(clk),
      .a_i(dz_q),
      .b_i(side_q[ST_DX+1].nz),
      .p_o(prod_dz_nz)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(DX_W)
  ) u_mul_dx_dx (
      .clk(clk),
      .a_i(dx_q),
      .b_i(dx_q),
      .p_o(prod_dx_dx)
  );

  kdb_setup_mul #(
      .A_W(DX_W),
      .B_W(DX_W)
  ) u_mul_dz_dz (
      .clk(clk),
      .a_i(dz_q),
      .b_i(dz_q),
      .p_o(prod_dz_dz)
  );

  // Stages 9 and 10: round a, l, alpha and c
  localparam int SQ_W = 2 * DX_W + 1;
  localparam int ROT_CUT = 30;
  localparam int SQ_CUT = 33;
  localparam int CARRY_W = 2;
  localparam int ROT_LO_W = ROT_CUT + CARRY_W;
  localparam int SQ_LO_W = SQ_CUT + CARRY_W;
  localparam int SQ_HI_W = SQ_W - SQ_CUT;

  // The low sums carry into the high sums a cycle later, and their
  // rounded-away bits are left unused
  logic signed [DX_W+TRIG_W-1:0] not_dx_cos;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROT_LO_W-1:0] a_lo;
  logic [ROT_LO_W-1:0] lat_lo;
  logic [ROT_LO_W-1:0] alpha_lo;
  logic [SQ_LO_W-1:0] c_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [LRAW_W-1:0] a_hi_q;
  logic signed [LRAW_W-1:0] lat_hi_q;
  logic signed [LRAW_W-1:0] alpha_hi_q;
  logic [SQ_HI_W-1:0] c_hi_q;
  logic [CARRY_W-1:0] a_carry_q;
  logic [CARRY_W-1:0] lat_carry_q;
  logic [CARRY_W-1:0] alpha_carry_q;
  logic [CARRY_W-1:0] c_carry_q;
  logic [SQ_CUT-17:0] c_lo_q;
  logic signed [LRAW_W-1:0] a_raw_q;
  logic signed [LRAW_W-1:0] lat_raw_q;
  logic signed [LRAW_W-1:0] alpha_raw_q;
  logic [SQ_W-17:0] c_raw_q;

  // The difference for l adds the complement and one
  assign not_dx_cos = ~prod_dx_cos;

  assign a_lo = ROT_LO_W'(prod_dx_sin[ROT_CUT-1:0]) + ROT_LO_W'(prod_dz_cos[ROT_CUT-1:0])
              + ROT_LO_W'(1 <<< 29);
  assign lat_lo = ROT_LO_W'(prod_dz_sin[ROT_CUT-1:0]) + ROT_LO_W'(not_dx_cos[ROT_CUT-1:0])
                + ROT_LO_W'((1 <<< 29) + 1);
  assign alpha_lo = ROT_LO_W'(prod_dx_nx[ROT_CUT-1:0]) + ROT_LO_W'(prod_dz_nz[ROT_CUT-1:0])
                  + ROT_LO_W'(1 <<< 29);
  assign c_lo = SQ_LO_W'(prod_dx_dx[SQ_CUT-1:0]) + SQ_LO_W'(prod_dz_dz[SQ_CUT-1:0])
              + SQ_LO_W'(1 <<< 15);

  always_ff @(posedge clk) begin
    a_hi_q        <= LRAW_W'(prod_dx_sin >>> ROT_CUT) + LRAW_W'(prod_dz_cos >>> ROT_CUT);
    lat_hi_q      <= LRAW_W'(prod_dz_sin >>> ROT_CUT) + LRAW_W'(not_dx_cos >>> ROT_CUT);
    alpha_hi_q    <= LRAW_W'(prod_dx_nx >>> ROT_CUT) + LRAW_W'(prod_dz_nz >>> ROT_CUT);
    c_hi_q        <= SQ_HI_W'(prod_dx_dx >>> SQ_CUT) + SQ_HI_W'(prod_dz_dz >>> SQ_CUT);
    a_carry_q     <= a_lo[ROT_CUT+:CARRY_W];
    lat_carry_q   <= lat_lo[ROT_CUT+:CARRY_W];
    alpha_carry_q <= alpha_lo[ROT_CUT+:CARRY_W];
    c_carry_q     <= c_lo[SQ_CUT+:CARRY_W];
    c_lo_q        <= c_lo[SQ_CUT-1:16];
  end

  always_ff @(posedge clk) begin
    a_raw_q     <= a_hi_q + LRAW_W'(a_carry_q);
    lat_raw_q   <= lat_hi_q + LRAW_W'(lat_carry_q);
    alpha_raw_q <= alpha_hi_q + LRAW_W'(alpha_carry_q);
    c_raw_q     <= {c_hi_q + SQ_HI_W'(c_carry_q), c_lo_q};
  end

  // Stage 11: saturate, and start the aperture product
  logic signed [GEO_W-1:0] a_sat;
  logic signed [GEO_W-1:0] alpha_sat;
  logic [C_W-1:0] c_sat;
  logic signed [APER_W-1:0] aper_factor;
  logic signed [LRAW_W+APER_W-1:0] prod_aper;

  localparam logic signed [LRAW_W-1:0] GEO_MAX = LRAW_W'((64'sd1 <<< (GEO_W - 1)) - 64'sd1);
  localparam logic signed [LRAW_W-1:0] GEO_MIN = -LRAW_W'(64'sd1 <<< (GEO_W - 1));

  always_comb begin
    a_sat = GEO_W'(a_raw_q);
    if (a_raw_q > GEO_MAX) begin
      a_sat = GEO_W'(GEO_MAX);
    end else if (a_raw_q < GEO_MIN) begin
      a_sat = GEO_W'(GEO_MIN);
    end

    alpha_sat = GEO_W'(alpha_raw_q);
    if (alpha_raw_q > GEO_MAX) begin
      alpha_sat = GEO_W'(GEO_MAX);
    end else if (alpha_raw_q < GEO_MIN) begin
      alpha_sat = GEO_W'(GEO_MIN);
    end

    c_sat = (|c_raw_q[SQ_W-17:C_W]) ? '1 : c_raw_q[C_W-1:0];
  end

  assign aper_factor = aper_factor_q;

  kdb_setup_mul #(
      .A_W(LRAW_W),
      .B_W(APER_W)
  ) u_mul_aper (
      .clk(clk),
      .a_i(lat_raw_q),
      .b_i(aper_factor),
      .p_o(prod_aper)
  );

  // Stage 14: lambda, or the fixed window index and aperture
  localparam int APROD_W = LRAW_W + APER_W;
  localparam int LAMBDA_CUT = 18;
  localparam int LAMBDA_RAW_W = APROD_W - LAMBDA_CUT;

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [APROD_W-1:0] lambda_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [LAMBDA_RAW_W-1:0] lambda_raw;
  logic signed [LAT_W-1:0] lambda_sat;
  logic signed [APROD_W-42:0] nu_index;
  logic [WIN_IDX_W-1:0] nu_idx;
  logic nu_inside;

  assign lambda_sum = prod_aper + APROD_W'(1 <<< (LAMBDA_CUT - 1));
  assign lambda_raw = lambda_sum[APROD_W-1:LAMBDA_CUT];
  assign nu_index   = prod_aper[APROD_W-1:41] + (APROD_W - 41)'(64);
  assign nu_inside  = prod_aper <= (APROD_W'(1) <<< 47) && prod_aper >= -(APROD_W'(1) <<< 47);

  localparam logic signed [LAMBDA_RAW_W-1:0] LAMBDA_MAX = LAMBDA_RAW_W'((64'sd1 <<< (LAT_W - 1)) - 64'sd1);
  localparam logic signed [LAMBDA_RAW_W-1:0] LAMBDA_MIN = -LAMBDA_RAW_W'(64'sd1 <<< (LAT_W - 1));

  always_comb begin
    lambda_sat = LAT_W'(lambda_raw);
    if (lambda_raw > LAMBDA_MAX) begin
      lambda_sat = LAT_W'(LAMBDA_MAX);
    end else if (lambda_raw < LAMBDA_MIN) begin
      lambda_sat = LAT_W'(LAMBDA_MIN);
    end

    if (nu_index < 0) begin
      nu_idx = '0;
    end else if (nu_index > (APROD_W - 41)'(WIN_ENTRIES - 1)) begin
      nu_idx = WIN_IDX_W'(WIN_ENTRIES - 1);
    end else begin
      nu_idx = WIN_IDX_W'(nu_index);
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
  logic signed [C_W+1:0] e0_full;
  logic signed [C_W+1:0] e0_q;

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

  assign e0_full = (C_W + 2)'({1'b0, side_q[ST_E0].c}) - ((C_W + 2)'(odd_sq) <<< 6);

  always_ff @(posedge clk) begin
    e0_q <= e0_full;
  end

  // Sideband and late results along the pipeline
  always_ff @(posedge clk) begin
    side_q[1] <= side_issue;
    for (int k = 1; k < LAT; k++) side_q[k+1] <= side_q[k];

    side_q[ST_BETA+1].beta         <= beta_sat;

    side_q[ST_SAT+1].a             <= a_sat;
    side_q[ST_SAT+1].alpha         <= alpha_sat;
    side_q[ST_SAT+1].c             <= c_sat;

    side_q[ST_APER+1].lat          <= desc_q.ap_mode ? '0 : lambda_sat;
    side_q[ST_APER+1].fixed_active <= desc_q.ap_mode && nu_inside;
    side_q[ST_APER+1].fixed_idx    <= desc_q.ap_mode ? nu_idx : '0;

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
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_wr_o.valid |-> int'(ctx_wr_o.lane) < LANES)
  else $error("context write to a lane that does not exist");

  a_done_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) setup_rsp_o.done |-> ctx_wr_o.valid)
  else $error("setup done without its last context write");

  a_setup_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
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
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[ST_ROOT] |-> root_low_square <= root_radicand && root_radicand < root_high_square)
  else $error("square root of the distance term is not exact");

  a_d0_rounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[LAT] && side_q[LAT].d0 != '0 |-> e0_q >= 0)
  else $error("E0 negative with D0 above zero");
`endif

endmodule
