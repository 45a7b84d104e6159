// Delay unit harness top

module tb_delay_top
  import kdb_pkg::*;
#(
    localparam kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    localparam int LANES = CFG.channels * CFG.beams / SLOTS,
    localparam int DESC_WORDS = 24
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [          1:0] position,
    input  logic [  RING_AW-1:0] holdoff,
    input  logic                 tab_valid,
    input  logic                 tab_write,
    input  logic [          9:0] tab_index,
    input  logic [         31:0] tab_wdata,
    output logic [         31:0] tab_rdata,
    input  logic                 desc_we,
    input  logic [          4:0] desc_addr,
    input  logic [         31:0] desc_data,
    input  logic                 setup_valid,
    input  logic                 setup_set,
    output logic                 setup_done,
    output logic                 setup_done_set,
    output logic [         15:0] setup_cycles,
    output logic                 ctx_wr_valid,
    output logic [          4:0] ctx_wr_lane,
    output logic [   SLOT_W-1:0] ctx_wr_slot,
    input  logic                 lt_we,
    input  logic [          2:0] lt_entry,
    input  logic [          1:0] lt_beam,
    input  logic [T_START_W-1:0] lt_t_start,
    input  logic                 per_start,
    input  logic                 per_valid,
    input  logic                 per_first,
    input  logic                 per_drop,
    input  logic [          2:0] per_entry,
    input  logic [    IDX_W-1:0] per_n,
    input  logic [LSAMPLE_W-1:0] per_m,
    input  logic                 per_set,
    output logic                 slot_valid,
    output logic [   SLOT_W-1:0] slot_idx,
    output logic                 slot_out,
    output logic [    IDX_W-1:0] slot_n,
    output logic [ LANES*32-1:0] req_words,
    output logic                 clamp_evt
);

  // Descriptor and line table held for the units
  logic [DESC_WORDS-1:0][31:0] desc_reg;
  kdb_desc_t desc;
  kdb_line_t [CFG.line_entries-1:0] line_tab;

  always_ff @(posedge clk) begin
    if (desc_we) desc_reg[desc_addr] <= desc_data;
    if (lt_we) line_tab[lt_entry].t_start[lt_beam] <= lt_t_start;
  end

  always_comb begin
    desc = '0;
    desc.beams = desc_reg[0][10:8];
    desc.ap_mode = desc_reg[0][12];
    desc.dax_log2g = desc_reg[0][18:16];
    desc.depth = desc_reg[1][DEPTH_W-1:0];
    desc.scale = desc_reg[2];
    desc.fnum = desc_reg[3][15:0];
    desc.inv_aperture = desc_reg[4];
    for (int b = 0; b < MAX_BEAMS; b++) begin
      desc.beam[b].origin_x = desc_reg[8+4*b];
      desc.beam[b].origin_z = desc_reg[9+4*b];
      desc.beam[b].dir_sin  = desc_reg[10+4*b];
      desc.beam[b].dir_cos  = desc_reg[11+4*b];
    end
  end

  kdb_setup_req_t setup_req;
  kdb_setup_rsp_t setup_rsp;
  kdb_tab_req_t   tab_req;
  kdb_tab_rsp_t   tab_rsp;
  kdb_ctx_wr_t    ctx_wr;
  kdb_period_t    period;
  kdb_slot_t      slot;
  kdb_tap_req_t   req       [LANES];
  kdb_evt_t       evt;

  assign setup_req = '{valid: setup_valid, set_sel: setup_set, desc: desc};
  assign tab_req = '{
          valid: tab_valid,
          write: tab_write,
          table_sel: TAB_ELEM,
          index: tab_index,
          wdata: tab_wdata
      };

  always_comb begin
    period           = '0;
    period.start     = per_start;
    period.tag.valid = per_valid;
    period.tag.first = per_first;
    period.tag.drop  = per_drop;
    period.tag.entry = per_entry;
    period.tag.n     = per_n;
    period.m         = per_m;
    period.set_sel   = per_set;
  end

  kdb_ctx_setup #(
      .CFG(CFG)
  ) u_ctx_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .position   (position),
      .setup_req_i(setup_req),
      .setup_rsp_o(setup_rsp),
      .tab_req_i  (tab_req),
      .tab_rsp_o  (tab_rsp),
      .ctx_wr_o   (ctx_wr)
  );

  kdb_delay_gen #(
      .CFG  (CFG),
      .req_t(kdb_tap_req_t)
  ) u_delay_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .holdoff_i (holdoff),
      .period_i  (period),
      .line_tab_i(line_tab),
      .ctx_wr_i  (ctx_wr),
      .slot_o    (slot),
      .req_o     (req),
      .evt_o     (evt)
  );

  assign tab_rdata      = tab_rsp.rdata;
  assign setup_done     = setup_rsp.done;
  assign setup_done_set = setup_rsp.set_sel;
  assign setup_cycles   = setup_rsp.cycles;
  assign ctx_wr_valid   = ctx_wr.valid;
  assign ctx_wr_lane    = ctx_wr.lane;
  assign ctx_wr_slot    = ctx_wr.slot;
  assign slot_valid     = slot.valid;
  assign slot_idx       = slot.slot;
  assign slot_out       = slot.tag.valid && !slot.tag.drop;
  assign slot_n         = slot.tag.n;
  assign clamp_evt      = evt.flag[FLAG_CLAMP];

  // Pack each request as tap0, phase, active, window index, pattern bit and valid
  for (genvar e = 0; e < LANES; e++) begin : g_pack
    assign req_words[32*e+:32] = {
      req[e].valid, req[e].dax_b, req[e].win_idx, req[e].active, req[e].phase, req[e].tap0
    };
  end

endmodule
