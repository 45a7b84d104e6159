// Four transmit sequencers on one probe

module kdb_tx_chain4
  import kdb_tx_pkg::*;
#(
    parameter int INSTANCES = 4,
    parameter int ELEMENTS  = 64
) (
    input  logic                                     clk,
    input  logic [INSTANCES-1:0]                     rst_n,
    input  logic [INSTANCES-1:0]                     hv_fault,
    input  logic                                     s_apb0_psel,
    input  logic                                     s_apb0_penable,
    input  logic                                     s_apb0_pwrite,
    input  logic [   APB_AW-1:0]                     s_apb0_paddr,
    input  logic [   APB_DW-1:0]                     s_apb0_pwdata,
    input  logic [ APB_DW/8-1:0]                     s_apb0_pstrb,
    input  logic [          2:0]                     s_apb0_pprot,
    output logic [   APB_DW-1:0]                     s_apb0_prdata,
    output logic                                     s_apb0_pready,
    output logic                                     s_apb0_pslverr,
    input  logic                                     s_apb1_psel,
    input  logic                                     s_apb1_penable,
    input  logic                                     s_apb1_pwrite,
    input  logic [   APB_AW-1:0]                     s_apb1_paddr,
    input  logic [   APB_DW-1:0]                     s_apb1_pwdata,
    input  logic [ APB_DW/8-1:0]                     s_apb1_pstrb,
    input  logic [          2:0]                     s_apb1_pprot,
    output logic [   APB_DW-1:0]                     s_apb1_prdata,
    output logic                                     s_apb1_pready,
    output logic                                     s_apb1_pslverr,
    input  logic                                     s_apb2_psel,
    input  logic                                     s_apb2_penable,
    input  logic                                     s_apb2_pwrite,
    input  logic [   APB_AW-1:0]                     s_apb2_paddr,
    input  logic [   APB_DW-1:0]                     s_apb2_pwdata,
    input  logic [ APB_DW/8-1:0]                     s_apb2_pstrb,
    input  logic [          2:0]                     s_apb2_pprot,
    output logic [   APB_DW-1:0]                     s_apb2_prdata,
    output logic                                     s_apb2_pready,
    output logic                                     s_apb2_pslverr,
    input  logic                                     s_apb3_psel,
    input  logic                                     s_apb3_penable,
    input  logic                                     s_apb3_pwrite,
    input  logic [   APB_AW-1:0]                     s_apb3_paddr,
    input  logic [   APB_DW-1:0]                     s_apb3_pwdata,
    input  logic [ APB_DW/8-1:0]                     s_apb3_pstrb,
    input  logic [          2:0]                     s_apb3_pprot,
    output logic [   APB_DW-1:0]                     s_apb3_prdata,
    output logic                                     s_apb3_pready,
    output logic                                     s_apb3_pslverr,
    output logic [INSTANCES*ELEMENTS-1:0]            tx_p,
    output logic [INSTANCES*ELEMENTS-1:0]            tx_n,
    output logic [INSTANCES-1:0]                     tx_active,
    output logic [INSTANCES-1:0]                     line_trigger,
    output logic [INSTANCES-1:0][     EVENT_W-1:0]   line_event,
    output logic [INSTANCES-1:0][      SYNC_W-1:0]   sync_out,
    output logic [INSTANCES-1:0]                     ready_out,
    output logic [INSTANCES-1:0]                     halt_out,
    output logic [INSTANCES-1:0]                     halt_in,
    output logic                                     ready_in,
    output logic [INSTANCES-1:0]                     irq,
    output int unsigned                              overlaps
);

  // Gather the APB buses into arrays
  logic [INSTANCES-1:0]                psel;
  logic [INSTANCES-1:0]                penable;
  logic [INSTANCES-1:0]                pwrite;
  logic [INSTANCES-1:0][   APB_AW-1:0] paddr;
  logic [INSTANCES-1:0][   APB_DW-1:0] pwdata;
  logic [INSTANCES-1:0][ APB_DW/8-1:0] pstrb;
  logic [INSTANCES-1:0][          2:0] pprot;
  logic [INSTANCES-1:0][   APB_DW-1:0] prdata;
  logic [INSTANCES-1:0]                pready;
  logic [INSTANCES-1:0]                pslverr;

  assign psel    = {s_apb3_psel, s_apb2_psel, s_apb1_psel, s_apb0_psel};
  assign penable = {s_apb3_penable, s_apb2_penable, s_apb1_penable, s_apb0_penable};
  assign pwrite  = {s_apb3_pwrite, s_apb2_pwrite, s_apb1_pwrite, s_apb0_pwrite};
  assign paddr   = {s_apb3_paddr, s_apb2_paddr, s_apb1_paddr, s_apb0_paddr};
  assign pwdata  = {s_apb3_pwdata, s_apb2_pwdata, s_apb1_pwdata, s_apb0_pwdata};
  assign pstrb   = {s_apb3_pstrb, s_apb2_pstrb, s_apb1_pstrb, s_apb0_pstrb};
  assign pprot   = {s_apb3_pprot, s_apb2_pprot, s_apb1_pprot, s_apb0_pprot};

  assign s_apb0_prdata  = prdata[0];
  assign s_apb1_prdata  = prdata[1];
  assign s_apb2_prdata  = prdata[2];
  assign s_apb3_prdata  = prdata[3];
  assign s_apb0_pready  = pready[0];
  assign s_apb1_pready  = pready[1];
  assign s_apb2_pready  = pready[2];
  assign s_apb3_pready  = pready[3];
  assign s_apb0_pslverr = pslverr[0];
  assign s_apb1_pslverr = pslverr[1];
  assign s_apb2_pslverr = pslverr[2];
  assign s_apb3_pslverr = pslverr[3];

  // Link the instances: the master's word to every slave, ready AND, halt OR
  logic [SYNC_W-1:0] master_word;

  assign master_word = sync_out[0];
  assign ready_in    = &ready_out[INSTANCES-1:1];

  for (genvar index = 0; index < INSTANCES; index++) begin : g_halt
    assign halt_in[index] = |(halt_out & ~(1 << index));
  end

  for (genvar index = 0; index < INSTANCES; index++) begin : g_tx
    localparam logic [POSITION_W-1:0] POSITION = index;
    logic [ELEMENTS-1:0] pulse_p;
    logic [ELEMENTS-1:0] pulse_n;

    kdb_tx u_tx (
        .clk          (clk),
        .rst_n        (rst_n[index]),
        .position     (POSITION),
        .sync_master  (index == 0),
        .s_apb_psel   (psel[index]),
        .s_apb_penable(penable[index]),
        .s_apb_pwrite (pwrite[index]),
        .s_apb_paddr  (paddr[index]),
        .s_apb_pwdata (pwdata[index]),
        .s_apb_pstrb  (pstrb[index]),
        .s_apb_pprot  (pprot[index]),
        .s_apb_prdata (prdata[index]),
        .s_apb_pready (pready[index]),
        .s_apb_pslverr(pslverr[index]),
        .tx_p         (pulse_p),
        .tx_n         (pulse_n),
        .tx_active    (tx_active[index]),
        .line_trigger (line_trigger[index]),
        .line_event   (line_event[index]),
        .sync_out     (sync_out[index]),
        .sync_in      (index == 0 ? SYNC_W'(0) : master_word),
        .ready_out    (ready_out[index]),
        .ready_in     (index == 0 ? ready_in : 1'b1),
        .halt_out     (halt_out[index]),
        .halt_in      (halt_in[index]),
        .hv_fault     (hv_fault[index]),
        .irq          (irq[index])
    );

    assign tx_p[index*ELEMENTS+:ELEMENTS] = pulse_p;
    assign tx_n[index*ELEMENTS+:ELEMENTS] = pulse_n;

    kdb_tx_port_log #(
        .PATH($sformatf("tx_ports_%0d.log", index))
    ) u_log (
        .clk         (clk),
        .rst_n       (rst_n[index]),
        .hv_fault    (hv_fault[index]),
        .position    (POSITION),
        .sync_master (index == 0),
        .psel        (psel[index]),
        .penable     (penable[index]),
        .pwrite      (pwrite[index]),
        .paddr       (paddr[index]),
        .pwdata      (pwdata[index]),
        .pstrb       (pstrb[index]),
        .prdata      (prdata[index]),
        .pready      (pready[index]),
        .pslverr     (pslverr[index]),
        .tx_p        (pulse_p),
        .tx_n        (pulse_n),
        .tx_active   (tx_active[index]),
        .line_trigger(line_trigger[index]),
        .line_event  (line_event[index]),
        .sync_out    (sync_out[index]),
        .sync_in     (index == 0 ? SYNC_W'(0) : master_word),
        .ready_out   (ready_out[index]),
        .ready_in    (index == 0 ? ready_in : 1'b1),
        .halt_out    (halt_out[index]),
        .halt_in     (halt_in[index]),
        .irq         (irq[index])
    );
  end

  // Count every clock edge that sees an element driven to both rails
  initial overlaps = 0;

  always @(posedge clk or negedge clk) begin
    if ((tx_p & tx_n) != '0) begin
      overlaps <= overlaps + 1;
      $error("tx_p and tx_n both high at %0t: %h", $realtime, tx_p & tx_n);
    end
  end

endmodule
