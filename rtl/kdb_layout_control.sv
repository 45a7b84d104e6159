// Layout slice registers and line sequencer

module kdb_layout_control
  import kdb_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic           [                            1:0] position,
    input  logic                                             terminal,
    input  logic                                             sample_en_i,
    input  logic                                             trigger_i,
    input  logic                                             psel,
    input  logic                                             penable,
    input  logic                                             pwrite,
    input  logic           [                     APB_AW-1:0] paddr,
    input  logic           [                     APB_DW-1:0] pwdata,
    input  logic           [                   APB_DW/8-1:0] pstrb,
    input  logic           [                            2:0] pprot,
    output logic           [                     APB_DW-1:0] prdata,
    output logic                                             pready,
    output logic                                             pslverr,
    output logic           [                    RING_AW-1:0] holdoff_o,
    output kdb_tab_req_t                                     tab_req_o,
    input  kdb_tab_rsp_t                                     elem_rsp_i,
    input  kdb_tab_rsp_t                                     interp_rsp_i,
    input  kdb_tab_rsp_t                                     fir_rsp_i,
    output kdb_setup_req_t                                   setup_req_o,
    input  kdb_setup_rsp_t                                   setup_rsp_i,
    output logic                                             sample_we_o,
    output logic           [                    RING_AW-1:0] sample_addr_o,
    output kdb_period_t                                      period_o,
    output kdb_line_t      [KDB_CFG_LAYOUT.line_entries-1:0] line_tab_o,
    input  kdb_evt_t                                         evt_i,
    output kdb_evt_t                                         evt_o,
    output logic                                             irq_o
);

  kdb_desc_t       desc;
  logic            desc_push;
  logic            queue_flush;
  logic      [1:0] queue_count;
  kdb_use_t        table_use;

  kdb_regs #(
      .CFG(KDB_CFG_LAYOUT)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .position     (position),
      .terminal     (terminal),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .desc_o       (desc),
      .push_o       (desc_push),
      .flush_o      (queue_flush),
      .queue_count_i(queue_count),
      .table_use_i  (table_use),
      .holdoff_o    (holdoff_o),
      .tab_req_o    (tab_req_o),
      .elem_rsp_i   (elem_rsp_i),
      .interp_rsp_i (interp_rsp_i),
      .fir_rsp_i    (fir_rsp_i),
      .setup_rsp_i  (setup_rsp_i),
      .evt_i        (evt_i),
      .irq_o        (irq_o)
  );

  kdb_line_seq #(
      .CFG(KDB_CFG_LAYOUT)
  ) u_line_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_en_i  (sample_en_i),
      .trigger_i    (trigger_i),
      .holdoff_i    (holdoff_o),
      .push_i       (desc_push),
      .desc_i       (desc),
      .flush_i      (queue_flush),
      .queue_count_o(queue_count),
      .table_use_o  (table_use),
      .setup_req_o  (setup_req_o),
      .setup_rsp_i  (setup_rsp_i),
      .sample_we_o  (sample_we_o),
      .sample_addr_o(sample_addr_o),
      .period_o     (period_o),
      .line_tab_o   (line_tab_o),
      .evt_o        (evt_o)
  );

endmodule
