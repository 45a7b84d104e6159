// Layout slice baseband

module kdb_layout_baseband
  import kdb_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           enable_i,
    input  kdb_line_t    [KDB_CFG_LAYOUT.line_entries-1:0] line_tab_i,
    input  kdb_tab_req_t                                   tab_req_i,
    output kdb_tab_rsp_t                                   tab_rsp_o,
    input  kdb_wsum_t                                      wsum_i,
    output logic                                           m_axis_tvalid,
    input  logic                                           m_axis_tready,
    output logic         [                     2*IQ_W-1:0] m_axis_tdata,
    output logic         [                     BEAM_W-1:0] m_axis_tid,
    output logic         [                            1:0] m_axis_tuser,
    output logic                                           m_axis_tlast,
    output kdb_evt_t                                       evt_o
);

  kdb_baseband #(
      .CFG  (KDB_CFG_LAYOUT),
      .req_t(kdb_wsum_t)
  ) u_baseband (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (enable_i),
      .line_tab_i   (line_tab_i),
      .tab_req_i    (tab_req_i),
      .tab_rsp_o    (tab_rsp_o),
      .wsum_i       (wsum_i),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .evt_o        (evt_o)
  );

endmodule
