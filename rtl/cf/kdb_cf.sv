// Kigoma-DBF color-flow processor

module kdb_cf
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type settings_t = kdb_cf_settings_t,
    parameter type ens_t = kdb_cf_ens_t,
    parameter type wr_req_t = kdb_cf_wr_req_t,
    parameter type full_t = kdb_cf_full_t,
    parameter type read_ctl_t = kdb_cf_read_ctl_t,
    parameter type rd_req_t = kdb_cf_rd_req_t,
    parameter type rd_rsp_t = kdb_cf_rd_rsp_t,
    parameter type coef_req_t = kdb_cf_coef_req_t,
    parameter type coef_rsp_t = kdb_cf_coef_rsp_t,
    parameter type page_evt_t = kdb_cf_page_evt_t,
    parameter type y_t = kdb_cf_y_t,
    parameter type corr_t = kdb_cf_corr_t,
    parameter type est_t = kdb_cf_est_t,
    parameter type events_t = kdb_cf_events_t,
    parameter type status_t = kdb_cf_status_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_apb_psel,
    input  logic                   s_apb_penable,
    input  logic                   s_apb_pwrite,
    input  logic [     APB_AW-1:0] s_apb_paddr,
    input  logic [     APB_DW-1:0] s_apb_pwdata,
    input  logic [   APB_DW/8-1:0] s_apb_pstrb,
    input  logic [            2:0] s_apb_pprot,
    output logic [     APB_DW-1:0] s_apb_prdata,
    output logic                   s_apb_pready,
    output logic                   s_apb_pslverr,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [     BEAT_W-1:0] s_axis_tdata,
    input  logic [      TID_W-1:0] s_axis_tid,
    input  logic [    TUSER_W-1:0] s_axis_tuser,
    input  logic                   s_axis_tlast,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [      OUT_W-1:0] m_axis_tdata,
    output logic [     SLOT_W-1:0] m_axis_tid,
    output logic [OUT_TUSER_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast,
    output logic                   irq
);

  // Reset release
  logic rst_sync_n;

  kdb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Registers and filter pages
  settings_t settings;
  coef_req_t coef_req;
  coef_rsp_t coef_rsp;
  page_evt_t ingest_page;
  page_evt_t clutter_page;
  events_t   events;
  status_t   status;

  kdb_cf_regs #(
      .CFG       (CFG),
      .settings_t(settings_t),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t),
      .page_evt_t(page_evt_t),
      .events_t  (events_t),
      .status_t  (status_t)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (s_apb_psel),
      .penable       (s_apb_penable),
      .pwrite        (s_apb_pwrite),
      .paddr         (s_apb_paddr),
      .pwdata        (s_apb_pwdata),
      .pstrb         (s_apb_pstrb),
      .pprot         (s_apb_pprot),
      .prdata        (s_apb_prdata),
      .pready        (s_apb_pready),
      .pslverr       (s_apb_pslverr),
      .settings_o    (settings),
      .coef_req_i    (coef_req),
      .coef_rsp_o    (coef_rsp),
      .ingest_page_i (ingest_page),
      .clutter_page_i(clutter_page),
      .events_i      (events),
      .status_i      (status),
      .irq_o         (irq)
  );

  // Ingest and buffer ownership
  wr_req_t   wr_req;
  full_t     full;
  read_ctl_t read_ctl;
  events_t   ingest_events;
  status_t   ingest_status;

  kdb_cf_ingest #(
      .CFG       (CFG),
      .settings_t(settings_t),
      .ens_t     (ens_t),
      .wr_t      (wr_req_t),
      .full_t    (full_t),
      .read_ctl_t(read_ctl_t),
      .page_evt_t(page_evt_t),
      .events_t  (events_t),
      .status_t  (status_t)
  ) u_ingest (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tid   (s_axis_tid),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .settings_i   (settings),
      .wr_o         (wr_req),
      .full_o       (full),
      .read_ctl_i   (read_ctl),
      .page_evt_o   (ingest_page),
      .events_o     (ingest_events),
      .status_o     (ingest_status)
  );

  // Ensemble memory
  rd_req_t rd_req;
  rd_rsp_t rd_rsp;

  kdb_cf_ens_mem #(
      .CFG     (CFG),
      .wr_t    (wr_req_t),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_ens_mem (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .wr_i (wr_req),
      .rd_i (rd_req),
      .rd_o (rd_rsp)
  );

  // Clutter filter
  y_t   y;
  logic credit_return;
  logic clutter_busy;

  kdb_cf_clutter #(
      .CFG       (CFG),
      .full_t    (full_t),
      .read_ctl_t(read_ctl_t),
      .rd_req_t  (rd_req_t),
      .rd_rsp_t  (rd_rsp_t),
      .coef_req_t(coef_req_t),
      .coef_rsp_t(coef_rsp_t),
      .page_evt_t(page_evt_t),
      .y_t       (y_t)
  ) u_clutter (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .full_i         (full),
      .read_ctl_o     (read_ctl),
      .rd_req_o       (rd_req),
      .rd_rsp_i       (rd_rsp),
      .coef_req_o     (coef_req),
      .coef_rsp_i     (coef_rsp),
      .page_evt_o     (clutter_page),
      .credit_return_i(credit_return),
      .y_o            (y),
      .busy_o         (clutter_busy)
  );

  // Autocorrelation and axial window
  corr_t corr;
  logic  autocorr_busy;

  kdb_cf_autocorr #(
      .CFG   (CFG),
      .y_t   (y_t),
      .corr_t(corr_t)
  ) u_autocorr (
      .clk   (clk),
      .rst_n (rst_sync_n),
      .y_i   (y),
      .corr_o(corr),
      .busy_o(autocorr_busy)
  );

  // Estimator
  est_t est;
  logic estimate_busy;

  kdb_cf_estimate #(
      .CFG   (CFG),
      .corr_t(corr_t),
      .est_t (est_t)
  ) u_estimate (
      .clk   (clk),
      .rst_n (rst_sync_n),
      .corr_i(corr),
      .est_o (est),
      .busy_o(estimate_busy)
  );

  // Output FIFO and stream
  logic delivered;
  logic out_empty;

  kdb_cf_out #(
      .CFG  (CFG),
      .est_t(est_t)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .est_i          (est),
      .credit_return_o(credit_return),
      .delivered_o    (delivered),
      .empty_o        (out_empty),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tid     (m_axis_tid),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast)
  );

  // Merge events and status for the register file
  always_comb begin
    events = ingest_events;
    events.delivered = ingest_events.delivered || delivered;
    status = ingest_status;
    status.pipe_busy = ingest_status.pipe_busy || clutter_busy || autocorr_busy
        || estimate_busy || !out_empty;
  end

`ifndef SYNTHESIS
  // Check no port is active in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> !s_axis_tready && !m_axis_tvalid && !s_apb_pready && !irq)
  else $error("a port is active in reset");

  // Check the estimator's busy against a count of the gates inside it
  localparam int ESTIMATE_COUNT_W = 7;

  logic [ESTIMATE_COUNT_W-1:0] estimate_count_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      estimate_count_q <= '0;
    end else begin
      estimate_count_q <= estimate_count_q + ESTIMATE_COUNT_W'(corr.valid)
          - ESTIMATE_COUNT_W'(est.valid);
    end
  end

  a_estimate_busy :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
      estimate_busy == (estimate_count_q != '0))
  else $error("estimator busy disagrees with the gates inside it");

  a_estimate_bound :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) !(&estimate_count_q))
  else $error("estimator count at its top");

  // Check the output stream holds while stalled
  a_output_held :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tid, m_axis_tuser, m_axis_tlast}
  ))
  else $error("output beat changed while stalled");
`endif

endmodule
