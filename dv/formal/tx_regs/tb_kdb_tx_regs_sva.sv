// Transmit register file properties in the simulator

`timescale 1ns / 1ps

module tb_kdb_tx_regs_sva;
  import kdb_tx_pkg::*;

  localparam int CYCLES = 60000;
  localparam int REPORT_EVERY = 20000;
  localparam logic [APB_AW-1:0] ADDR_COMMIT = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_READBACK = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_PAGE = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_DESC = 12'h100;
  localparam kdb_tx_cfg_t CFG = '{
      elements: 4,
      pages: KDB_TX_CFG.pages,
      events: KDB_TX_CFG.events,
      waveforms: KDB_TX_CFG.waveforms,
      runs: KDB_TX_CFG.runs,
      instances: KDB_TX_CFG.instances
  };

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               psel = 1'b0;
  logic               penable = 1'b0;
  logic               pwrite = 1'b0;
  logic [APB_AW-1:0]  paddr = '0;
  logic [APB_DW-1:0]  pwdata = '0;
  kdb_tx_seq_status_t status = '0;
  kdb_tx_fetch_req_t  fetch_req = '0;
  int                 fails = 0;
  int                 commits_idle = 0;
  int                 commits_other = 0;
  int                 refused_checks = 0;
  int                 fetches = 0;
  int                 cycle_count = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_count++;

  // Unit under test, the event pages as flops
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

  kdb_tx_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .position   (2'd0),
      .sync_master(1'b1),
      .fault_i    (1'b0),
      .tx_active_i(1'b0),
      .halt_in_i  (1'b0),
      .ready_in_i (1'b1),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (4'hF),
      .pprot      (3'd0),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .ctrl_o     (ctrl),
      .status_i   (status),
      .evt_i      ('0),
      .fetch_req_i(fetch_req),
      .fetch_rsp_o(fetch_rsp),
      .ram_req_o  (ram_req),
      .ram_rsp_i  (ram_rsp),
      .elem_req_i ('0),
      .elem_rsp_o (elem_rsp),
      .wave_o     (wave),
      .wave_len_o (wave_len),
      .on_time_o  (on_time),
      .irq_o      (irq)
  );

  // Properties
  logic [CFG.pages-1:0] written;

  always_comb begin
    for (int page = 0; page < CFG.pages; page++) begin
      written[page] = ram_req[page].ce && ram_req[page].we;
    end
  end

  a_page_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) status.running |-> !written[status.page])
  else begin
    fails++;
    $error("a_page_in_use: page %0d written while running on it", status.page);
  end

  a_fetch_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req.valid |=> fetch_rsp.valid)
  else begin
    fails++;
    $error("a_fetch_answer: fetch not answered in the next cycle");
  end

  a_fetch_only_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_req.valid |=> !fetch_rsp.valid)
  else begin
    fails++;
    $error("a_fetch_only_answer: answer without a fetch");
  end

  a_fetch_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_req.valid |-> ram_req[fetch_req.page].ce && !ram_req[fetch_req.page].we)
  else begin
    fails++;
    $error("a_fetch_reads: fetch without a read of its page");
  end

  c_write_idle :
  cover property (@(posedge clk) disable iff (!rst_n) written != '0 && !status.running) commits_idle++;
  c_write_other_page :
  cover property (@(posedge clk) disable iff (!rst_n) status.running && written[~status.page]) commits_other++;
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      status.running && pready && pslverr && $past(paddr) == ADDR_COMMIT) refused_checks++;
  c_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_req.valid) fetches++;

  // One APB access, set up at a falling edge
  task automatic apb(input logic write, input logic [APB_AW-1:0] addr, input logic [APB_DW-1:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!pready);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Status and fetches of a sequencer that runs, flips pages and stops at random
  // The sequencer leaves at least one cycle between two fetches.
  int since_fetch = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      since_fetch = fetch_req.valid ? 0 : since_fetch + 1;
      if ($urandom_range(0, 199) == 0) status.running = !status.running;
      if ($urandom_range(0, 99) == 0) status.page = ~status.page;
      fetch_req       = '0;
      fetch_req.valid = status.running && since_fetch > 0 && $urandom_range(0, 5) == 0;
      fetch_req.page  = $urandom_range(0, 4) == 0 ? ~status.page : status.page;
      fetch_req.index = EVENT_W'($urandom_range(0, 7));
    end
  end

  // Host traffic: staging words, commits and readbacks to both pages, page writes
  initial begin
    $display("transmit register file properties, %0d cycles", CYCLES);
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    @(negedge clk);
    for (int access = 0; cycle_count < CYCLES; access++) begin
      unique case ($urandom_range(0, 4))
        0: apb(1'b1, ADDR_DESC + APB_AW'(4 * $urandom_range(0, 7)), $urandom);
        1, 2: apb(1'b1, ADDR_COMMIT, {23'd0, 1'($urandom_range(0, 1)), 8'($urandom_range(0, 7))});
        3: apb(1'b1, ADDR_READBACK, {23'd0, 1'($urandom_range(0, 1)), 8'($urandom_range(0, 7))});
        default: apb(1'b1, ADDR_PAGE, 32'($urandom_range(0, 1)));
      endcase
      if (access % 4000 == 3999) begin
        $display("access %0d, cycle %0d: %0d assertion failures", access + 1, cycle_count, fails);
      end
    end

    // Every cover must be hit
    $display("covers: commits while idle %0d, to the other page %0d, refused %0d, fetches %0d",
             commits_idle, commits_other, refused_checks, fetches);
    if (commits_idle == 0 || commits_other == 0 || refused_checks == 0 || fetches == 0) begin
      fails++;
      $error("a cover was not reached");
    end
    $display("%0d passed, %0d failed", fails == 0 ? 1 : 0, fails == 0 ? 0 : 1);
    $finish;
  end

endmodule
