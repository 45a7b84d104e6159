// Delay unit check in the layout configuration

module tb_delay_layout;
  import kdb_pkg::*;

  localparam kdb_cfg_t CFG = KDB_CFG_LAYOUT;
  localparam int LANES = CFG.channels * CFG.beams / SLOTS;
  localparam int CONTEXTS = LANES * SLOTS;
  localparam int HOLDOFF = 300;
  localparam int PERIOD = 10;
  localparam int OUTPUTS = 24;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  kdb_setup_req_t                        setup_req;
  kdb_setup_rsp_t                        setup_rsp;
  kdb_tab_req_t                          tab_req;
  kdb_tab_rsp_t                          tab_rsp;
  kdb_ctx_wr_t                           ctx_wr;
  kdb_period_t                           period;
  kdb_line_t      [CFG.line_entries-1:0] line_tab;
  kdb_slot_t                             slot;
  kdb_tap_req_t                          req       [LANES];
  kdb_evt_t                              evt;

  kdb_ctx_setup #(
      .CFG(CFG)
  ) u_ctx_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .position   (2'd1),
      .setup_req_i(setup_req),
      .setup_rsp_o(setup_rsp),
      .tab_req_i  (tab_req),
      .tab_rsp_o  (tab_rsp),
      .ctx_wr_o   (ctx_wr)
  );

  kdb_delay_gen #(
      .CFG  (CFG),
      .req_t(kdb_tap_req_t)
  ) u_delay_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .holdoff_i (10'(HOLDOFF)),
      .period_i  (period),
      .line_tab_i(line_tab),
      .ctx_wr_i  (ctx_wr),
      .slot_o    (slot),
      .req_o     (req),
      .evt_o     (evt)
  );

  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int writes = 0;
  int order_errors = 0;
  int request_cycle = 0;
  int done_count = 0;
  int done_cycles = 0;
  int slot_cycles = 0;
  int output_slots = 0;
  int lane_requests = 0;
  int start_cycle[$];
  int slot_latency[$];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // Monitor context writes, completion, slots and requests
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ctx_wr.valid) begin
      if (int'(ctx_wr.lane) * SLOTS + int'(ctx_wr.slot) != writes) order_errors++;
      writes <= writes + 1;
    end
    if (setup_rsp.done) begin
      done_count  <= done_count + 1;
      done_cycles <= setup_rsp.cycles;
      if (int'(setup_rsp.cycles) != cycle - request_cycle) order_errors++;
    end
    if (period.start) start_cycle.push_back(cycle);
    if (slot.valid) begin
      slot_cycles <= slot_cycles + 1;
      if (slot.slot == '0 && start_cycle.size() > 0) begin
        slot_latency.push_back(cycle - start_cycle.pop_front());
      end
      if (slot.tag.valid && !slot.tag.drop) output_slots <= output_slots + 1;
    end
    for (int e = 0; e < LANES; e++) begin
      if (req[e].valid) begin
        lane_requests++;
        if (!slot.valid || !slot.tag.valid || slot.tag.drop) order_errors++;
      end
    end
    if (cycle > WATCHDOG) begin
      $error("cycle watchdog expired");
      $finish;
    end
  end

  // Run one period
  task automatic run_period(input bit valid, input bit drop, input int n);
    period           = '0;
    period.start     = 1'b1;
    period.tag.valid = valid;
    period.tag.drop  = drop;
    period.tag.first = valid && n == 0;
    period.tag.n     = IDX_W'(n);
    period.m         = LSAMPLE_W'(n + HOLDOFF);
    @(negedge clk);
    period.start = 1'b0;
    repeat (PERIOD - 1) @(negedge clk);
  endtask

  initial begin
    setup_req = '0;
    tab_req   = '0;
    period    = '0;
    line_tab  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Write and read back one element table word
    $display("layout: element table access");
    @(negedge clk);
    tab_req = '{
        valid: 1'b1,
        write: 1'b1,
        table_sel: TAB_ELEM,
        index: 10'd5,
        wdata: 32'h1234_5678
    };
    @(negedge clk);
    tab_req.write = 1'b0;
    @(negedge clk);
    check(tab_rsp.rdata == 32'h1234_5678, "element table read-back");
    tab_req = '0;

    // Abandon one setup, then run the real one
    $display("layout: setup, abandoned once");
    setup_req.desc.beams = 3'd2;
    setup_req.desc.scale = 32'h0200_0000;
    setup_req.desc.fnum  = 16'h1000;
    for (int b = 0; b < MAX_BEAMS; b++) setup_req.desc.beam[b].dir_cos = 32'h4000_0000;
    setup_req.valid = 1'b1;
    @(negedge clk);
    setup_req.valid = 1'b0;
    repeat (20) @(negedge clk);
    setup_req.valid = 1'b1;
    request_cycle   = cycle;
    writes          = 0;
    @(negedge clk);
    setup_req.valid = 1'b0;
    repeat (200) @(negedge clk);
    check(done_count == 1, "one setup completion after the abandoned request");
    check(writes == CONTEXTS, $sformatf("%0d context writes, expected %0d", writes, CONTEXTS));
    check(done_cycles < 700, $sformatf("setup took %0d cycles", done_cycles));

    // Idle, dropped and output periods
    $display("layout: %0d output periods", OUTPUTS);
    run_period(1'b0, 1'b0, 0);
    run_period(1'b1, 1'b1, 0);
    for (int n = 0; n < OUTPUTS; n++) run_period(1'b1, 1'b0, n);
    run_period(1'b0, 1'b0, 0);
    repeat (20) @(negedge clk);

    check(order_errors == 0, $sformatf("%0d ordering errors", order_errors));
    check(slot_cycles == SLOTS * (OUTPUTS + 3), $sformatf("%0d slot cycles", slot_cycles));
    check(output_slots == SLOTS * OUTPUTS, $sformatf("%0d output slots", output_slots));
    check(lane_requests == LANES * SLOTS * OUTPUTS, $sformatf("%0d requests", lane_requests));
    check(slot_latency.size() == OUTPUTS + 3, "every period gave its slots");
    foreach (slot_latency[k]) begin
      check(slot_latency[k] == slot_latency[0], "slot latency fixed");
    end
    $display("layout: slot latency %0d cycles, setup %0d cycles", slot_latency[0], done_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("layout check failed");
    $finish;
  end

endmodule
