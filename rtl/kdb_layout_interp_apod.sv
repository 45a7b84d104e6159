// Layout slice interpolation and apodization

module kdb_layout_interp_apod
  import kdb_pkg::*;
(
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  kdb_line_t    [                       KDB_CFG_LAYOUT.line_entries-1:0] line_tab_i,
    input  kdb_tab_req_t                                                          tab_req_i,
    output kdb_tab_rsp_t                                                          tab_rsp_o,
    input  kdb_slot_t                                                             slot_i,
    input  kdb_tap_rsp_t [KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS-1:0] req_i,
    output kdb_slot_t                                                             slot_o,
    output kdb_term_t    [KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS-1:0] rsp_o,
    output kdb_evt_t                                                              evt_o
);

  kdb_tap_rsp_t req[KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS];
  kdb_term_t    rsp[KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS];

  for (
      genvar lane = 0; lane < KDB_CFG_LAYOUT.channels * KDB_CFG_LAYOUT.beams / SLOTS; lane++
  ) begin : g_lane
    assign req[lane]   = req_i[lane];
    assign rsp_o[lane] = rsp[lane];
  end

  kdb_interp_apod #(
      .CFG  (KDB_CFG_LAYOUT),
      .req_t(kdb_tap_rsp_t),
      .rsp_t(kdb_term_t)
  ) u_interp_apod (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_tab_i(line_tab_i),
      .tab_req_i (tab_req_i),
      .tab_rsp_o (tab_rsp_o),
      .slot_i    (slot_i),
      .req_i     (req),
      .slot_o    (slot_o),
      .rsp_o     (rsp),
      .evt_o     (evt_o)
  );

endmodule
