// Layout slice sample buffer

module kdb_layout_sample_buf
  import kdb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sample_we_i,
    input logic [RING_AW-1:0] sample_addr_i,
    input logic [KDB_CFG_LAYOUT.channels-1:0][SAMPLE_W-1:0] sample_data_i,
    input kdb_slot_t slot_i,
    input kdb_tap_req_t [KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS-1:0] req_i,
    output kdb_slot_t slot_o,
    output kdb_tap_rsp_t [KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS-1:0] rsp_o
);

  kdb_tap_req_t req[KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS];
  kdb_tap_rsp_t rsp[KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS];

  for (
      genvar lane = 0; lane < KDB_CFG_LAYOUT.channels * KDB_CFG_LAYOUT.beams / SLOTS; lane++
  ) begin : g_lane
    assign req[lane]   = req_i[lane];
    assign rsp_o[lane] = rsp[lane];
  end

  kdb_sample_buf #(
      .CFG  (KDB_CFG_LAYOUT),
      .req_t(kdb_tap_req_t),
      .rsp_t(kdb_tap_rsp_t)
  ) u_sample_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_we_i  (sample_we_i),
      .sample_addr_i(sample_addr_i),
      .sample_data_i(sample_data_i),
      .slot_i       (slot_i),
      .req_i        (req),
      .slot_o       (slot_o),
      .rsp_o        (rsp)
  );

endmodule
