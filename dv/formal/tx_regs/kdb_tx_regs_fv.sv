// Transmit register file formal harness

module kdb_tx_regs_fv
  import kdb_tx_pkg::*;
#(
    parameter int ELEMENTS = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic               [POSITION_W-1:0]   position,
    input logic                                  sync_master,
    input logic                                  fault,
    input logic                                  tx_active,
    input logic                                  halt_in,
    input logic                                  ready_in,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic               [APB_AW-1:0]       paddr,
    input logic               [APB_DW-1:0]       pwdata,
    input logic               [APB_DW/8-1:0]     pstrb,
    input logic               [2:0]              pprot,
    input kdb_tx_seq_status_t                    status,
    input kdb_tx_evt_t                           evt,
    input kdb_tx_fetch_req_t                     fetch_req,
    input kdb_tx_ram_rsp_t    [KDB_TX_CFG.pages-1:0] ram_rsp_flat,
    input kdb_tx_elem_req_t                      elem_req
);

  localparam kdb_tx_cfg_t CFG = '{
      elements: ELEMENTS,
      pages: KDB_TX_CFG.pages,
      events: KDB_TX_CFG.events,
      waveforms: KDB_TX_CFG.waveforms,
      runs: KDB_TX_CFG.runs,
      instances: KDB_TX_CFG.instances
  };

  // Reset at the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Unit under proof
  logic [APB_DW-1:0] prdata;
  logic              pready;
  logic              pslverr;
  kdb_tx_ctrl_t      ctrl;
  kdb_tx_fetch_rsp_t fetch_rsp;
  kdb_tx_ram_req_t   ram_req [CFG.pages];
  kdb_tx_ram_rsp_t   ram_rsp [CFG.pages];
  kdb_tx_elem_rsp_t  elem_rsp;
  kdb_tx_run_t       [CFG.waveforms-1:0][CFG.runs-1:0] wave;
  logic              [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len;
  logic              [ON_TIME_W-1:0] on_time;
  logic              irq;

  for (genvar page = 0; page < CFG.pages; page++) begin : g_page
    assign ram_rsp[page] = ram_rsp_flat[page];
  end

  kdb_tx_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .position   (position),
      .sync_master(sync_master),
      .fault_i    (fault),
      .tx_active_i(tx_active),
      .halt_in_i  (halt_in),
      .ready_in_i (ready_in),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .ctrl_o     (ctrl),
      .status_i   (status),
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

  // Previous fetch request
  logic fetch_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_q <= 1'b0;
    end else begin
      fetch_req_q <= fetch_req.valid;
    end
  end

  // Properties
  logic [CFG.pages-1:0] written;

  always_comb begin
    for (int page = 0; page < CFG.pages; page++) begin
      written[page] = ram_req[page].ce && ram_req[page].we;
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      a_page_in_use : assert (!status.running || !written[status.page]);
      a_fetch_answer : assert (fetch_rsp.valid == fetch_req_q);
      a_fetch_reads : assert (!fetch_req.valid || (ram_req[fetch_req.page].ce && !ram_req[fetch_req.page].we));
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      c_write_idle : cover (written != '0 && !status.running);
      c_write_other_page : cover (status.running && written[~status.page]);
      c_fetch : cover (fetch_req.valid);
    end
  end

endmodule
