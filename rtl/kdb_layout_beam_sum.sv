// Layout slice summation and cascade

module kdb_layout_beam_sum
  import kdb_pkg::*;
(
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic         [                                                   1:0] position,
    input  kdb_slot_t                                                             slot_i,
    input  kdb_term_t    [KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS-1:0] req_i,
    input  kdb_cascade_t                                                          cascade_i,
    output kdb_cascade_t                                                          cascade_o,
    output kdb_sum_t                                                              sum_o,
    output kdb_evt_t                                                              evt_o
);

  kdb_term_t req[KDB_CFG_LAYOUT.channels*KDB_CFG_LAYOUT.beams/SLOTS];

  for (
      genvar lane = 0; lane < KDB_CFG_LAYOUT.channels * KDB_CFG_LAYOUT.beams / SLOTS; lane++
  ) begin : g_lane
    assign req[lane] = req_i[lane];
  end

  kdb_beam_sum #(
      .CFG  (KDB_CFG_LAYOUT),
      .req_t(kdb_term_t),
      .rsp_t(kdb_sum_t)
  ) u_beam_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .position (position),
      .slot_i   (slot_i),
      .req_i    (req),
      .cascade_i(cascade_i),
      .cascade_o(cascade_o),
      .sum_o    (sum_o),
      .evt_o    (evt_o)
  );

endmodule
