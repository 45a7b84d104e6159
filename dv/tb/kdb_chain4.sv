// Four-slice chain for the testbench

module kdb_chain4
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter int SLICES = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [             SLICES-1:0]               slice_rst_n,
    input  logic                                         sample_en,
    input  logic [SLICES*CFG.channels-1:0][SAMPLE_W-1:0] sample_data,
    input  logic                                         trigger,
    input  logic [             SLICES-1:0]               s_apb_psel,
    input  logic                                         s_apb_penable,
    input  logic                                         s_apb_pwrite,
    input  logic [             APB_AW-1:0]               s_apb_paddr,
    input  logic [             APB_DW-1:0]               s_apb_pwdata,
    input  logic [           APB_DW/8-1:0]               s_apb_pstrb,
    input  logic [                    2:0]               s_apb_pprot,
    output logic [             SLICES-1:0][  APB_DW-1:0] s_apb_prdata,
    output logic [             SLICES-1:0]               s_apb_pready,
    output logic [             SLICES-1:0]               s_apb_pslverr,
    output logic                                         cascade_out_valid,
    output logic [          CASCADE_W-1:0]               cascade_out_data,
    output logic [          LINE_ID_W-1:0]               cascade_out_tag,
    output logic                                         cascade_out_first,
    output logic                                         cascade_out_mark,
    output logic                                         m_axis_tvalid,
    input  logic                                         m_axis_tready,
    output logic [             2*IQ_W-1:0]               m_axis_tdata,
    output logic [             BEAM_W-1:0]               m_axis_tid,
    output logic [                    1:0]               m_axis_tuser,
    output logic                                         m_axis_tlast,
    output logic [             SLICES-1:0]               irq
);

  localparam int TERMINAL = SLICES - 1;

  // Cascade links, one more than there are hops
  logic [  SLICES:0]                link_valid;
  logic [  SLICES:0][CASCADE_W-1:0] link_data;
  logic [  SLICES:0][LINE_ID_W-1:0] link_tag;
  logic [  SLICES:0]                link_first;
  logic [  SLICES:0]                link_mark;

  // Streams of every slice, only the terminal one is used
  logic [SLICES-1:0]                stream_valid;
  logic [SLICES-1:0][   2*IQ_W-1:0] stream_data;
  logic [SLICES-1:0][   BEAM_W-1:0] stream_id;
  logic [SLICES-1:0][          1:0] stream_user;
  logic [SLICES-1:0]                stream_last;

  // Tie off the head input
  assign link_valid[0] = 1'b0;
  assign link_data[0]  = '0;
  assign link_tag[0]   = '0;
  assign link_first[0] = 1'b0;
  assign link_mark[0]  = 1'b0;

  // Reset of the chain, and of one slice alone
  logic [SLICES-1:0] slice_reset_n;
  assign slice_reset_n = {SLICES{rst_n}} & slice_rst_n;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    kdb_slice #(
        .CFG(CFG)
    ) u_slice (
        .clk              (clk),
        .rst_n            (slice_reset_n[slice]),
        .position         (2'(slice)),
        .terminal         (slice == TERMINAL),
        .sample_en        (sample_en),
        .sample_data      (sample_data[slice*CFG.channels+:CFG.channels]),
        .trigger          (trigger),
        .cascade_in_valid (link_valid[slice]),
        .cascade_in_data  (link_data[slice]),
        .cascade_in_tag   (link_tag[slice]),
        .cascade_in_first (link_first[slice]),
        .cascade_in_mark  (link_mark[slice]),
        .cascade_out_valid(link_valid[slice+1]),
        .cascade_out_data (link_data[slice+1]),
        .cascade_out_tag  (link_tag[slice+1]),
        .cascade_out_first(link_first[slice+1]),
        .cascade_out_mark (link_mark[slice+1]),
        .s_apb_psel       (s_apb_psel[slice]),
        .s_apb_penable    (s_apb_penable),
        .s_apb_pwrite     (s_apb_pwrite),
        .s_apb_paddr      (s_apb_paddr),
        .s_apb_pwdata     (s_apb_pwdata),
        .s_apb_pstrb      (s_apb_pstrb),
        .s_apb_pprot      (s_apb_pprot),
        .s_apb_prdata     (s_apb_prdata[slice]),
        .s_apb_pready     (s_apb_pready[slice]),
        .s_apb_pslverr    (s_apb_pslverr[slice]),
        .m_axis_tvalid    (stream_valid[slice]),
        .m_axis_tready    (slice == TERMINAL ? m_axis_tready : 1'b1),
        .m_axis_tdata     (stream_data[slice]),
        .m_axis_tid       (stream_id[slice]),
        .m_axis_tuser     (stream_user[slice]),
        .m_axis_tlast     (stream_last[slice]),
        .irq              (irq[slice])
    );
  end

  // Terminal outputs
  assign cascade_out_valid = link_valid[SLICES];
  assign cascade_out_data  = link_data[SLICES];
  assign cascade_out_tag   = link_tag[SLICES];
  assign cascade_out_first = link_first[SLICES];
  assign cascade_out_mark  = link_mark[SLICES];
  assign m_axis_tvalid     = stream_valid[TERMINAL];
  assign m_axis_tdata      = stream_data[TERMINAL];
  assign m_axis_tid        = stream_id[TERMINAL];
  assign m_axis_tuser      = stream_user[TERMINAL];
  assign m_axis_tlast      = stream_last[TERMINAL];

`ifndef SYNTHESIS
  for (genvar slice = 0; slice < TERMINAL; slice++) begin : g_quiet
    a_quiet_stream :
    assert property (@(posedge clk) disable iff (!rst_n) !stream_valid[slice])
    else $error("non-terminal slice %0d offered a stream beat", slice);
  end
`endif

endmodule
