// Layout slice, 16 channels and 2 beams

module kdb_slice_layout
  import kdb_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [                        1:0]               position,
    input  logic                                             terminal,
    input  logic                                             sample_en,
    input  logic [KDB_CFG_LAYOUT.channels-1:0][SAMPLE_W-1:0] sample_data,
    input  logic                                             trigger,
    input  logic                                             cascade_in_valid,
    input  logic [              CASCADE_W-1:0]               cascade_in_data,
    input  logic [              LINE_ID_W-1:0]               cascade_in_tag,
    input  logic                                             cascade_in_first,
    input  logic                                             cascade_in_mark,
    output logic                                             cascade_out_valid,
    output logic [              CASCADE_W-1:0]               cascade_out_data,
    output logic [              LINE_ID_W-1:0]               cascade_out_tag,
    output logic                                             cascade_out_first,
    output logic                                             cascade_out_mark,
    input  logic                                             s_apb_psel,
    input  logic                                             s_apb_penable,
    input  logic                                             s_apb_pwrite,
    input  logic [                 APB_AW-1:0]               s_apb_paddr,
    input  logic [                 APB_DW-1:0]               s_apb_pwdata,
    input  logic [               APB_DW/8-1:0]               s_apb_pstrb,
    input  logic [                        2:0]               s_apb_pprot,
    output logic [                 APB_DW-1:0]               s_apb_prdata,
    output logic                                             s_apb_pready,
    output logic                                             s_apb_pslverr,
    output logic                                             m_axis_tvalid,
    input  logic                                             m_axis_tready,
    output logic [                 2*IQ_W-1:0]               m_axis_tdata,
    output logic [                 BEAM_W-1:0]               m_axis_tid,
    output logic [                        1:0]               m_axis_tuser,
    output logic                                             m_axis_tlast,
    output logic                                             irq
);

  localparam int LANES = KDB_CFG_LAYOUT.channels * KDB_CFG_LAYOUT.beams / SLOTS;

  // Reset release
  logic rst_sync_n;

  kdb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Capture samples at their enable
  logic [KDB_CFG_LAYOUT.channels-1:0][SAMPLE_W-1:0] sample_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sample_q <= '0;
    end else if (sample_en) begin
      sample_q <= sample_data;
    end
  end

  // Control plane
  kdb_tab_req_t                                     tab_req;
  kdb_tab_rsp_t                                     elem_rsp;
  kdb_tab_rsp_t                                     interp_rsp;
  kdb_tab_rsp_t                                     fir_rsp;
  kdb_setup_req_t                                   setup_req;
  kdb_setup_rsp_t                                   setup_rsp;
  kdb_ctx_wr_t                                      ctx_wr;
  kdb_period_t                                      period;
  kdb_line_t      [KDB_CFG_LAYOUT.line_entries-1:0] line_tab;
  logic           [                    RING_AW-1:0] holdoff;
  logic                                             sample_we;
  logic           [                    RING_AW-1:0] sample_addr;
  kdb_evt_t                                         seq_evt;
  kdb_evt_t                                         delay_evt;
  kdb_evt_t                                         interp_evt;
  kdb_evt_t                                         sum_evt;
  kdb_evt_t                                         coh_evt;
  kdb_evt_t                                         bb_evt;
  kdb_evt_t                                         evt;

  kdb_layout_control u_control (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .position     (position),
      .terminal     (terminal),
      .sample_en_i  (sample_en),
      .trigger_i    (trigger),
      .psel         (s_apb_psel),
      .penable      (s_apb_penable),
      .pwrite       (s_apb_pwrite),
      .paddr        (s_apb_paddr),
      .pwdata       (s_apb_pwdata),
      .pstrb        (s_apb_pstrb),
      .pprot        (s_apb_pprot),
      .prdata       (s_apb_prdata),
      .pready       (s_apb_pready),
      .pslverr      (s_apb_pslverr),
      .holdoff_o    (holdoff),
      .tab_req_o    (tab_req),
      .elem_rsp_i   (elem_rsp),
      .interp_rsp_i (interp_rsp),
      .fir_rsp_i    (fir_rsp),
      .setup_req_o  (setup_req),
      .setup_rsp_i  (setup_rsp),
      .sample_we_o  (sample_we),
      .sample_addr_o(sample_addr),
      .period_o     (period),
      .line_tab_o   (line_tab),
      .evt_i        (evt),
      .evt_o        (seq_evt),
      .irq_o        (irq)
  );

  kdb_layout_ctx_setup u_ctx_setup (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .position   (position),
      .setup_req_i(setup_req),
      .setup_rsp_o(setup_rsp),
      .tab_req_i  (tab_req),
      .tab_rsp_o  (elem_rsp),
      .ctx_wr_o   (ctx_wr)
  );

  // Datapath
  kdb_slot_t                delay_slot;
  kdb_tap_req_t [LANES-1:0] tap_req;
  kdb_slot_t                buf_slot;
  kdb_tap_rsp_t [LANES-1:0] tap_rsp;
  kdb_slot_t                interp_slot;
  kdb_term_t    [LANES-1:0] term;
  kdb_sum_t                 beam_sums;
  kdb_wsum_t                weighted;
  kdb_cascade_t             cascade_in;
  kdb_cascade_t             cascade_out;

  kdb_layout_delay_gen u_delay_gen (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .holdoff_i (holdoff),
      .period_i  (period),
      .line_tab_i(line_tab),
      .ctx_wr_i  (ctx_wr),
      .slot_o    (delay_slot),
      .req_o     (tap_req),
      .evt_o     (delay_evt)
  );

  kdb_layout_sample_buf u_sample_buf (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .sample_we_i  (sample_we),
      .sample_addr_i(sample_addr),
      .sample_data_i(sample_q),
      .slot_i       (delay_slot),
      .req_i        (tap_req),
      .slot_o       (buf_slot),
      .rsp_o        (tap_rsp)
  );

  kdb_layout_interp_apod u_interp_apod (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .line_tab_i(line_tab),
      .tab_req_i (tab_req),
      .tab_rsp_o (interp_rsp),
      .slot_i    (buf_slot),
      .req_i     (tap_rsp),
      .slot_o    (interp_slot),
      .rsp_o     (term),
      .evt_o     (interp_evt)
  );

  assign cascade_in = '{
          valid: cascade_in_valid,
          tag: cascade_in_tag,
          first: cascade_in_first,
          mark: cascade_in_mark,
          data: cascade_in_data
      };

  kdb_layout_beam_sum u_beam_sum (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .position (position),
      .slot_i   (interp_slot),
      .req_i    (term),
      .cascade_i(cascade_in),
      .cascade_o(cascade_out),
      .sum_o    (beam_sums),
      .evt_o    (sum_evt)
  );

  assign cascade_out_valid = cascade_out.valid;
  assign cascade_out_data  = cascade_out.data;
  assign cascade_out_tag   = cascade_out.tag;
  assign cascade_out_first = cascade_out.first;
  assign cascade_out_mark  = cascade_out.mark;

  // Terminal back end
  kdb_layout_coherence u_coherence (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .enable_i  (terminal),
      .line_tab_i(line_tab),
      .sum_i     (beam_sums),
      .wsum_o    (weighted),
      .evt_o     (coh_evt)
  );

  kdb_layout_baseband u_baseband (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .enable_i     (terminal),
      .line_tab_i   (line_tab),
      .tab_req_i    (tab_req),
      .tab_rsp_o    (fir_rsp),
      .wsum_i       (weighted),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .evt_o        (bb_evt)
  );

  // Merge unit events
  assign evt = seq_evt | delay_evt | interp_evt | sum_evt | coh_evt | bb_evt;

endmodule
