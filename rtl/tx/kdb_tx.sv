// Kigoma-DBF transmit sequencer

module kdb_tx
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  POSITION_W-1:0] position,
    input  logic                    sync_master,
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [      APB_AW-1:0] s_apb_paddr,
    input  logic [      APB_DW-1:0] s_apb_pwdata,
    input  logic [    APB_DW/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [      APB_DW-1:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,
    output logic [CFG.elements-1:0] tx_p,
    output logic [CFG.elements-1:0] tx_n,
    output logic                    tx_active,
    output logic                    line_trigger,
    output logic [     EVENT_W-1:0] line_event,
    output logic [      SYNC_W-1:0] sync_out,
    input  logic [      SYNC_W-1:0] sync_in,
    output logic                    ready_out,
    input  logic                    ready_in,
    output logic                    halt_out,
    input  logic                    halt_in,
    input  logic                    hv_fault,
    output logic                    irq
);

  // Reset release
  logic rst_sync_n;

  kdb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Register the straps
  // A flop behind each strap keeps the port's input delay off the paths into
  // the halt logic and the counters. The straps are static, settled long
  // before the block leaves reset and read by no unit before then, so these
  // flops load every cycle and take no reset.
  logic [POSITION_W-1:0] position_q;
  logic                  sync_master_q;

  always_ff @(posedge clk) begin
    position_q    <= position;
    sync_master_q <= sync_master;
  end

  // Fault clamp
  logic clear_n;
  logic fault;

  kdb_tx_fault_sync u_fault_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .hv_fault  (hv_fault),
      .clear_n   (clear_n),
      .fault     (fault)
  );

  // Register file, tables and event memory port
  logic                                                   fire_active;
  kdb_tx_ctrl_t                                           ctrl;
  kdb_tx_seq_status_t                                     seq_status;
  kdb_tx_evt_t                                            seq_evt;
  kdb_tx_evt_t                                            calc_evt;
  kdb_tx_evt_t                                            fire_evt;
  kdb_tx_evt_t                                            evt;
  kdb_tx_fetch_req_t                                      fetch_req;
  kdb_tx_fetch_rsp_t                                      fetch_rsp;
  kdb_tx_ram_req_t                                        ram_req    [CFG.pages];
  kdb_tx_ram_rsp_t                                        ram_rsp    [CFG.pages];
  kdb_tx_elem_req_t                                       elem_req;
  kdb_tx_elem_rsp_t                                       elem_rsp;
  kdb_tx_run_t        [CFG.waveforms-1:0][  CFG.runs-1:0] wave;
  logic               [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len;
  logic               [    ON_TIME_W-1:0]                 on_time;

  kdb_tx_regs #(
      .CFG        (CFG),
      .ctrl_t     (kdb_tx_ctrl_t),
      .status_t   (kdb_tx_seq_status_t),
      .evt_t      (kdb_tx_evt_t),
      .fetch_req_t(kdb_tx_fetch_req_t),
      .fetch_rsp_t(kdb_tx_fetch_rsp_t),
      .ram_req_t  (kdb_tx_ram_req_t),
      .ram_rsp_t  (kdb_tx_ram_rsp_t),
      .elem_req_t (kdb_tx_elem_req_t),
      .elem_rsp_t (kdb_tx_elem_rsp_t)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .position   (position_q),
      .sync_master(sync_master_q),
      .fault_i    (fault),
      .tx_active_i(fire_active),
      .halt_in_i  (halt_in),
      .ready_in_i (ready_in),
      .psel       (s_apb_psel),
      .penable    (s_apb_penable),
      .pwrite     (s_apb_pwrite),
      .paddr      (s_apb_paddr),
      .pwdata     (s_apb_pwdata),
      .pstrb      (s_apb_pstrb),
      .pprot      (s_apb_pprot),
      .prdata     (s_apb_prdata),
      .pready     (s_apb_pready),
      .pslverr    (s_apb_pslverr),
      .ctrl_o     (ctrl),
      .status_i   (seq_status),
      .evt_i      (evt),
      .fetch_req_i(fetch_req),
      .fetch_rsp_o(fetch_rsp),
      .ram_req_o  (ram_req),
      .ram_rsp_i  (ram_rsp),
      .elem_req_i (elem_req),
      .elem_rsp_o (elem_rsp),
      .wave_o     (wave),
      .wave_len_o (wave_len),
      .on_time_o  (on_time),
      .irq_o      (irq)
  );

  // Event pages, one macro each
  for (genvar page = 0; page < CFG.pages; page++) begin : g_page
    kdb_tx_event_ram #(
        .WORDS(CFG.events),
        .WIDTH(DESC_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_req[page].ce),
        .we   (ram_req[page].we),
        .addr (ram_req[page].addr),
        .wdata(ram_req[page].wdata),
        .rdata(ram_rsp[page].rdata)
    );
  end

  // Run control, fetch, timeline and links
  kdb_tx_calc_req_t    calc_req;
  kdb_tx_calc_rsp_t    calc_rsp;
  kdb_tx_fire_ctrl_t   fire_ctrl;
  kdb_tx_fire_status_t fire_status;

  kdb_tx_sequencer #(
      .CFG          (CFG),
      .ctrl_t       (kdb_tx_ctrl_t),
      .status_t     (kdb_tx_seq_status_t),
      .evt_t        (kdb_tx_evt_t),
      .fetch_req_t  (kdb_tx_fetch_req_t),
      .fetch_rsp_t  (kdb_tx_fetch_rsp_t),
      .calc_req_t   (kdb_tx_calc_req_t),
      .calc_rsp_t   (kdb_tx_calc_rsp_t),
      .fire_ctrl_t  (kdb_tx_fire_ctrl_t),
      .fire_status_t(kdb_tx_fire_status_t)
  ) u_sequencer (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sync_master   (sync_master_q),
      .fault_i       (fault),
      .ctrl_i        (ctrl),
      .status_o      (seq_status),
      .evt_o         (seq_evt),
      .fetch_req_o   (fetch_req),
      .fetch_rsp_i   (fetch_rsp),
      .calc_req_o    (calc_req),
      .calc_rsp_i    (calc_rsp),
      .wave_len_i    (wave_len),
      .fire_ctrl_o   (fire_ctrl),
      .fire_status_i (fire_status),
      .sync_o        (sync_out),
      .sync_i        (sync_in),
      .ready_o       (ready_out),
      .ready_i       (ready_in),
      .halt_o        (halt_out),
      .halt_i        (halt_in),
      .line_trigger_o(line_trigger),
      .line_event_o  (line_event)
  );

  // Fire delays
  kdb_tx_delay_wr_t delay_wr;

  kdb_tx_delay_calc #(
      .CFG       (CFG),
      .req_t     (kdb_tx_calc_req_t),
      .rsp_t     (kdb_tx_calc_rsp_t),
      .elem_req_t(kdb_tx_elem_req_t),
      .elem_rsp_t(kdb_tx_elem_rsp_t),
      .wr_t      (kdb_tx_delay_wr_t),
      .evt_t     (kdb_tx_evt_t)
  ) u_delay_calc (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .position  (position_q),
      .req_i     (calc_req),
      .rsp_o     (calc_rsp),
      .elem_req_o(elem_req),
      .elem_rsp_i(elem_rsp),
      .delay_wr_o(delay_wr),
      .evt_o     (calc_evt)
  );

  // Element channels and pulser outputs
  kdb_tx_fire #(
      .CFG     (CFG),
      .ctrl_t  (kdb_tx_fire_ctrl_t),
      .status_t(kdb_tx_fire_status_t),
      .wr_t    (kdb_tx_delay_wr_t),
      .evt_t   (kdb_tx_evt_t)
  ) u_fire (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .clear_n   (clear_n),
      .delay_wr_i(delay_wr),
      .ctrl_i    (fire_ctrl),
      .status_o  (fire_status),
      .wave_i    (wave),
      .on_time_i (on_time),
      .tx_p      (tx_p),
      .tx_n      (tx_n),
      .tx_active (tx_active),
      .active_o  (fire_active),
      .evt_o     (fire_evt)
  );

  // Merge unit events
  assign evt = seq_evt | calc_evt | fire_evt;

`ifndef SYNTHESIS
  // Pulser codes
  a_never_both :
  assert property (@(posedge clk) (tx_p & tx_n) == '0)
  else $error("tx_p and tx_n high together");

  // Outputs while the fault clamp or reset holds
  a_clear_outputs :
  assert property (@(posedge clk) !clear_n |-> tx_p == '0 && tx_n == '0 && !tx_active)
  else $error("pulser output or tx_active high under the clamp");

  a_reset_outputs :
  assert property (@(posedge clk) !rst_sync_n |->
      halt_out && !s_apb_pready && !ready_out && !line_trigger && !irq &&
      sync_out == '0 && tx_p == '0 && tx_n == '0 && !tx_active)
  else $error("an output left its reset value in reset");

  // Drive only while active
  a_drive_active :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) (tx_p | tx_n) != '0 |-> tx_active)
  else $error("element driven outside tx_active");

  // Slaves never drive the sync word
  a_slave_quiet :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) !sync_master_q |-> sync_out == '0)
  else $error("a slave drove a sync word");
`endif

endmodule
