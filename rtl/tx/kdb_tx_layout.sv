// Layout transmit sequencer, 16 elements

module kdb_tx_layout
  import kdb_tx_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [                POSITION_W-1:0] position,
    input  logic                                  sync_master,
    input  logic                                  s_apb_psel,
    input  logic                                  s_apb_penable,
    input  logic                                  s_apb_pwrite,
    input  logic [                    APB_AW-1:0] s_apb_paddr,
    input  logic [                    APB_DW-1:0] s_apb_pwdata,
    input  logic [                  APB_DW/8-1:0] s_apb_pstrb,
    input  logic [                           2:0] s_apb_pprot,
    output logic [                    APB_DW-1:0] s_apb_prdata,
    output logic                                  s_apb_pready,
    output logic                                  s_apb_pslverr,
    output logic [KDB_TX_CFG_LAYOUT.elements-1:0] tx_p,
    output logic [KDB_TX_CFG_LAYOUT.elements-1:0] tx_n,
    output logic                                  tx_active,
    output logic                                  line_trigger,
    output logic [                   EVENT_W-1:0] line_event,
    output logic [                    SYNC_W-1:0] sync_out,
    input  logic [                    SYNC_W-1:0] sync_in,
    output logic                                  ready_out,
    input  logic                                  ready_in,
    output logic                                  halt_out,
    input  logic                                  halt_in,
    input  logic                                  hv_fault,
    output logic                                  irq
);

  kdb_tx #(
      .CFG(KDB_TX_CFG_LAYOUT)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .position     (position),
      .sync_master  (sync_master),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .tx_p         (tx_p),
      .tx_n         (tx_n),
      .tx_active    (tx_active),
      .line_trigger (line_trigger),
      .line_event   (line_event),
      .sync_out     (sync_out),
      .sync_in      (sync_in),
      .ready_out    (ready_out),
      .ready_in     (ready_in),
      .halt_out     (halt_out),
      .halt_in      (halt_in),
      .hv_fault     (hv_fault),
      .irq          (irq)
  );

endmodule
