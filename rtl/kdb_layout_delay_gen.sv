// Layout slice delay generator

module kdb_layout_delay_gen
  import kdb_pkg::*;
(
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic         [                                           RING_AW-1:0] holdoff_i,
    input  kdb_period_t                                                           period_i,
    input  kdb_line_t    [                       KDB_CFG_LAYOUT.line_entries-1:0] line_tab_i,
    input  kdb_ctx_wr_t                                                           ctx_wr_i,
    output kdb_slot_t                                                             slot_o,
    output kdb_tap_req_t [KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS-1:0] req_o,
    output kdb_evt_t                                                              evt_o
);

  kdb_tap_req_t req[KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS];

  kdb_delay_gen #(
      .CFG  (KDB_CFG_LAYOUT),
      .req_t(kdb_tap_req_t)
  ) u_delay_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .holdoff_i (holdoff_i),
      .period_i  (period_i),
      .line_tab_i(line_tab_i),
      .ctx_wr_i  (ctx_wr_i),
      .slot_o    (slot_o),
      .req_o     (req),
      .evt_o     (evt_o)
  );

  for (
      genvar lane = 0; lane < KDB_CFG_LAYOUT.channels * KDB_CFG_LAYOUT.beams / SLOTS; lane++
  ) begin : g_lane
    assign req_o[lane] = req[lane];
  end

endmodule
