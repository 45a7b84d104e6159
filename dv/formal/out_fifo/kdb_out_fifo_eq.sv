// Output FIFO at a reduced depth for equivalence runs

module kdb_out_fifo_eq
  import kdb_pkg::*;
#(
    parameter int FIFO_DEPTH = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    enable_i,
    input  logic                                    valid_i,
    input  logic                                    drop_i,
    input  logic                                    first_i,
    input  logic                                    last_i,
    input  logic                                    mark_i,
    input  logic        [            2:0]           beams_i,
    input  logic signed [2*MAX_BEAMS-1:0][IQ_W-1:0] data_i,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic        [     2*IQ_W-1:0]           m_axis_tdata,
    output logic        [     BEAM_W-1:0]           m_axis_tid,
    output logic        [            1:0]           m_axis_tuser,
    output logic                                    m_axis_tlast,
    output kdb_evt_t                                evt_o
);

  localparam kdb_cfg_t CFG = '{
      channels: KDB_CFG_PRODUCT.channels,
      beams: KDB_CFG_PRODUCT.beams,
      line_entries: KDB_CFG_PRODUCT.line_entries,
      fifo_depth: FIFO_DEPTH
  };

  kdb_out_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (enable_i),
      .valid_i      (valid_i),
      .drop_i       (drop_i),
      .first_i      (first_i),
      .last_i       (last_i),
      .mark_i       (mark_i),
      .beams_i      (beams_i),
      .data_i       (data_i),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .evt_o        (evt_o)
  );

endmodule
