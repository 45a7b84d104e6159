// Register file unit testbench

`timescale 1ns / 1ps

module tb_kdb_regs;
  import kdb_pkg::*;

  localparam kdb_cfg_t CFG = KDB_CFG_PRODUCT;
  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int ACC_W1C = 2;
  localparam int ACC_WO = 3;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [11:0] UNMAPPED[12] = '{
      12'h03C,
      12'h0FC,
      12'h1A4,
      12'h138,
      12'h13C,
      12'h1FC,
      12'h002,
      12'h101,
      12'hD7C,
      12'hDFC,
      12'hE00,
      12'hFFC
  };

  `include "regmap_expect.svh"

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b1;
  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic           [  APB_AW-1:0] paddr = '0;
  logic           [  APB_DW-1:0] pwdata = '0;
  logic           [APB_DW/8-1:0] pstrb = '1;
  logic           [  APB_DW-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  kdb_desc_t                     desc;
  logic                          push;
  logic                          flush;
  logic           [         1:0] queue_count = '0;
  kdb_use_t                      table_use = '0;
  logic           [ RING_AW-1:0] holdoff;
  kdb_tab_req_t                  tab_req;
  kdb_tab_rsp_t                  elem_rsp;
  kdb_tab_rsp_t                  interp_rsp;
  kdb_tab_rsp_t                  fir_rsp;
  kdb_setup_rsp_t                setup_rsp = '0;
  kdb_evt_t                      evt = '0;
  logic                          irq;

  always #1.25 clk = ~clk;

  kdb_regs #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .position     (2'd2),
      .terminal     (1'b1),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .desc_o       (desc),
      .push_o       (push),
      .flush_o      (flush),
      .queue_count_i(queue_count),
      .table_use_i  (table_use),
      .holdoff_o    (holdoff),
      .tab_req_o    (tab_req),
      .elem_rsp_i   (elem_rsp),
      .interp_rsp_i (interp_rsp),
      .fir_rsp_i    (fir_rsp),
      .setup_rsp_i  (setup_rsp),
      .evt_i        (evt),
      .irq_o        (irq)
  );

  // Table stubs answer in the next cycle
  logic [APB_DW-1:0] table_mem    [4][1024];
  int                table_writes;

  always_ff @(posedge clk) begin
    elem_rsp   <= '0;
    interp_rsp <= '0;
    fir_rsp    <= '0;
    if (tab_req.valid) begin
      if (tab_req.write) begin
        table_mem[tab_req.table_sel][tab_req.index] <= tab_req.wdata;
        table_writes <= table_writes + 1;
      end else begin
        case (tab_req.table_sel)
          TAB_ELEM: elem_rsp.rdata <= table_mem[TAB_ELEM][tab_req.index];
          TAB_FIR:  fir_rsp.rdata <= table_mem[TAB_FIR][tab_req.index];
          default:  interp_rsp.rdata <= table_mem[tab_req.table_sel][tab_req.index];
        endcase
      end
    end
  end

  // Push and flush monitors
  int        pushes;
  int        flushes;
  kdb_desc_t pushed;

  always @(posedge clk) begin
    if (push) begin
      pushes <= pushes + 1;
      pushed <= desc;
      if (!pready) begin
        $error("push outside the cycle of pready");
      end
    end
    if (flush) flushes <= flushes + 1;
  end

  // Test bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("  FAIL %s: %s", test_name, what);
    end
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    $display("test %s", name);
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("  pass %s", test_name);
    end else begin
      failed++;
    end
  endtask

  // APB access with a wait-state check
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error,
                     input logic [3:0] strobe = 4'hF);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(posedge clk);
    while (!pready) begin
      waits++;
      @(posedge clk);
      if (waits > 4) break;
    end
    check(waits == 1, $sformatf("access to %03x took %0d wait states", addr, waits));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit expect_error,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, rdata, error, strobe);
    check(error == expect_error, $sformatf(
          "write %03x: pslverr %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic error;
    apb(1'b0, addr, '0, data, error);
    check(error == expect_error, $sformatf(
          "read %03x: pslverr %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == value, $sformatf("read %03x = %08x, expected %08x", addr, data, value));
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int reg_index(input logic [11:0] addr);
    for (int i = 0; i < REGS; i++) begin
      if (REG_ADDR[i] == addr) return i;
    end
    return -1;
  endfunction

  // Good descriptor for push tests
  task automatic stage_good();
    write_reg(12'h100, 32'h0000_0305, 1'b0);  // line 5, 3 beams, F-number mode
    write_reg(12'h104, 32'd1024, 1'b0);
    write_reg(12'h108, 32'h0100_0000, 1'b0);
    write_reg(12'h10C, 32'h1800, 1'b0);
    write_reg(12'h110, 32'h0, 1'b0);
    write_reg(12'h114, {16'd1000, 16'd8}, 1'b0);
    write_reg(12'h118, 32'h0003_0204, 1'b0);
  endtask

  task automatic expect_push(input bit expect_error, input string what);
    int count_before;
    count_before = pushes;
    write_reg(12'h1A0, 32'h1, expect_error);
    @(negedge clk);
    check(pushes == count_before + (expect_error ? 0 : 1), {"push count after ", what});
  endtask

  initial begin
    logic [31:0] data;
    logic        error;
    int          index;
    logic [5:0][31:0] near_top;

    table_writes = 0;
    foreach (table_mem[t, i]) table_mem[t][i] = '0;
    #0.5 rst_n = 1'b0;
    pushes  = 0;
    flushes = 0;
    $display("register file unit test");

    // Response held low through reset
    begin_test("reset_pready");
    psel = 1'b1;
    penable = 1'b1;
    repeat (4) begin
      @(posedge clk);
      check(!pready && !irq, "pready or irq high in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    end_test();

    // First access right after reset
    begin_test("first_cycle_after_reset");
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    paddr  = 12'h000;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(!pready, "no wait state");
    @(posedge clk);
    check(pready && prdata == 32'h4B44_4246 && !pslverr, "ID read right after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    end_test();

    begin_test("reset_values");
    for (int i = 0; i < REGS; i++) begin
      read_reg(REG_ADDR[i], data);
      check(data == REG_RESET[i], $sformatf(
            "%s = %08x, expected %08x", REG_NAME[i], data, REG_RESET[i]));
    end
    check(holdoff == 10'd512, "holdoff_o at reset");
    end_test();

    begin_test("read_write_access");
    for (int i = 0; i < REGS; i++) begin
      logic [31:0] pattern;
      logic [31:0] expected;
      if (REG_NAME[i] == "HOLDOFF" || REG_NAME[i] == "DESC_PUSH" || REG_NAME[i] == "CTRL") continue;
      pattern = 32'hA5C3_5A3C ^ (i * 32'h0101_0101);
      case (int'(REG_ACCESS[i]))
        ACC_RW: begin
          write_reg(REG_ADDR[i], pattern, 1'b0);
          expected = pattern & REG_MASK[i];
          expect_reg(REG_ADDR[i], expected);
          write_reg(REG_ADDR[i], REG_RESET[i], 1'b0);
        end
        ACC_RO: begin
          write_reg(REG_ADDR[i], pattern, 1'b1);
          expect_reg(REG_ADDR[i], REG_RESET[i]);
        end
        default: ;
      endcase
    end
    end_test();

    begin_test("write_only_reads_zero");
    expect_reg(12'h008, 32'h0);
    expect_reg(12'h1A0, 32'h0);
    end_test();

    begin_test("partial_strobe");
    write_reg(12'h114, 32'h3FF, 1'b1, 4'b0111);
    expect_reg(12'h114, 32'h10);
    write_reg(12'h11C, 32'h1234_5678, 1'b1, 4'b1110);
    expect_reg(12'h11C, 32'h0);
    write_reg(12'h800, 32'h1234, 1'b1, 4'b0011);
    check(table_writes == 0, "table written by a partial write");
    end_test();

    begin_test("unmapped");
    for (int i = 0; i < 12; i++) begin
      logic [11:0] addr;
      addr = UNMAPPED[i];
      read_reg(addr, data, 1'b1);
      check(data == 0, "unmapped read data");
      write_reg(addr, 32'hFFFF_FFFF, 1'b1);
    end
    check(table_writes == 0, "table written by an unmapped write");
    expect_reg(12'h014, 32'h0);
    end_test();

    begin_test("holdoff_range");
    write_reg(12'h018, 32'd255, 1'b1);
    expect_reg(12'h018, 32'd512);
    write_reg(12'h018, 32'd1015, 1'b1);
    write_reg(12'h018, 32'h0001_0100, 1'b1);
    write_reg(12'h018, 32'd256, 1'b0);
    expect_reg(12'h018, 32'd256);
    check(holdoff == 10'd256, "holdoff_o follows the register");
    write_reg(12'h018, 32'd1014, 1'b0);
    expect_reg(12'h018, 32'd1014);
    table_use.any = 1'b1;
    write_reg(12'h018, 32'd600, 1'b1);
    expect_reg(12'h018, 32'd1014);
    table_use.any = 1'b0;
    write_reg(12'h018, 32'd512, 1'b0);
    end_test();

    begin_test("push_good");
    stage_good();
    expect_push(1'b0, "good descriptor");
    check(
        pushed.line_id == 8'd5 && pushed.beams == 3'd3 && pushed.depth == 15'd1024
          && pushed.coh_window == 6'd8 && pushed.coh_eps == 16'd1000 && pushed.decim == 5'd4
          && pushed.gain_shift == 4'd2 && pushed.cic_shift == 5'd3 && pushed.fnum == 16'h1800
          && pushed.scale == 32'h0100_0000,
        "pushed descriptor fields");
    write_reg(12'h120 + 12'h40 + 12'h10, 32'hFFFF_8001, 1'b0);
    write_reg(12'h120 + 12'h60 + 12'h14, 32'hDEAD_BEEF, 1'b0);
    expect_push(1'b0, "beam fields");
    check(
        pushed.beam[2].t_start == 16'h8001 && pushed.beam[3].nco_phase == 32'hDEAD_BEEF
          && pushed.beam[0].dir_cos == 32'h4000_0000,
        "pushed beam fields");
    expect_reg(12'h100, 32'h0000_0305);
    end_test();

    begin_test("push_checks");
    // each case changes one field of a good descriptor, then restores it
    stage_good();
    write_reg(12'h100, 32'h0000_0005, 1'b0);
    expect_push(1'b1, "zero beams");
    write_reg(12'h100, 32'h0000_0505, 1'b0);
    expect_push(1'b1, "beams above the build");
    write_reg(12'h100, 32'h0000_0405, 1'b0);
    expect_push(1'b0, "beams equal to the build");
    stage_good();
    write_reg(12'h104, 32'd255, 1'b0);
    expect_push(1'b1, "depth 255");
    write_reg(12'h104, 32'd16385, 1'b0);
    expect_push(1'b1, "depth 16385");
    write_reg(12'h104, 32'd16384, 1'b0);
    expect_push(1'b0, "depth 16384");
    write_reg(12'h104, 32'd256, 1'b0);
    expect_push(1'b0, "depth 256");
    stage_good();
    write_reg(12'h108, 32'd0, 1'b0);
    expect_push(1'b1, "zero scale");
    stage_good();
    write_reg(12'h10C, 32'h07FF, 1'b0);
    expect_push(1'b1, "F-number below 0.5");
    write_reg(12'h10C, 32'h4001, 1'b0);
    expect_push(1'b1, "F-number above 4");
    write_reg(12'h10C, 32'h4000, 1'b0);
    expect_push(1'b0, "F-number 4");
    // fixed aperture ignores the F-number and needs inv_h
    write_reg(12'h100, 32'h0000_1305, 1'b0);
    write_reg(12'h10C, 32'h0, 1'b0);
    expect_push(1'b1, "fixed aperture with zero inv_h");
    write_reg(12'h110, 32'h0000_0100, 1'b0);
    expect_push(1'b0, "fixed aperture with inv_h");
    stage_good();
    write_reg(12'h114, {16'd0, 16'd7}, 1'b0);
    expect_push(1'b1, "odd window");
    write_reg(12'h114, {16'd0, 16'd2}, 1'b0);
    expect_push(1'b1, "window 2");
    write_reg(12'h114, {16'd0, 16'd34}, 1'b0);
    expect_push(1'b1, "window 34");
    write_reg(12'h114, {16'd32769, 16'd32}, 1'b0);
    expect_push(1'b1, "eps above one");
    write_reg(12'h114, {16'd32768, 16'd4}, 1'b0);
    expect_push(1'b0, "window 4, eps one");
    stage_good();
    write_reg(12'h118, 32'd1, 1'b0);
    expect_push(1'b1, "decimation 1");
    write_reg(12'h118, 32'd17, 1'b0);
    expect_push(1'b1, "decimation 17");
    write_reg(12'h118, 32'd16, 1'b0);
    expect_push(1'b0, "decimation 16");
    stage_good();
    queue_count = 2'd2;
    expect_push(1'b1, "full queue");
    queue_count = 2'd1;
    expect_push(1'b0, "queue with room");
    queue_count = 2'd0;
    end_test();

    begin_test("flush");
    index = flushes;
    write_reg(12'h008, 32'h0, 1'b0);
    @(negedge clk);
    check(flushes == index, "flush on a write of 0");
    write_reg(12'h008, 32'h1, 1'b0);
    @(negedge clk);
    check(flushes == index + 1, "no flush on a write of 1");
    end_test();

    begin_test("flags_w1c_irq");
    @(negedge clk);
    evt.flag = 10'b10_0000_0101;
    @(negedge clk);
    evt.flag = '0;
    expect_reg(12'h010, 32'h205);
    check(!irq, "irq with all flags masked");
    write_reg(12'h014, 32'h004, 1'b0);
    repeat (2) @(negedge clk);
    check(irq, "irq with an enabled flag set");
    write_reg(12'h010, 32'h004, 1'b0);
    expect_reg(12'h010, 32'h201);
    repeat (2) @(negedge clk);
    check(!irq, "irq after its flag was cleared");
    // set and clear in the same cycle: the flag stays set
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h010;
    pwdata = 32'h201;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready, "second access cycle");
    evt.flag[0] = 1'b1;
    @(negedge clk);
    evt.flag = '0;
    psel = 1'b0;
    penable = 1'b0;
    expect_reg(12'h010, 32'h001);
    write_reg(12'h010, 32'h3FF, 1'b0);
    expect_reg(12'h010, 32'h000);
    write_reg(12'h014, 32'h000, 1'b0);
    end_test();

    begin_test("counters");
    for (int c = 0; c < 6; c++) begin
      repeat (c + 3) begin
        @(negedge clk);
        evt = '0;
        case (c)
          0: evt.line_done = 1'b1;
          1: evt.line_aborted = 1'b1;
          2: evt.trig_ignored = 1'b1;
          3: evt.line_out = 1'b1;
          4: evt.line_marked = 1'b1;
          default: evt.line_dropped = 1'b1;
        endcase
      end
      @(negedge clk);
      evt = '0;
      expect_reg(12'h020 + 12'(4 * c), 32'(c + 3));
    end
    // an increment in the cycle of the read is not seen by that read
    fork
      read_reg(12'h020, data);
      begin
        @(negedge clk);
        @(posedge clk);
        #0.1 evt.line_done = 1'b1;
        @(posedge clk);
        #0.1 evt.line_done = 1'b0;
      end
    join
    check(data == 32'd3, $sformatf("read during increment returned %0d", data));
    expect_reg(12'h020, 32'd4);
    end_test();

    // Deposit start values near the top with a force released at once, so
    // that the counters hold them until their next increment
    begin_test("counter_saturation");
    @(negedge clk);
    for (int c = 0; c < 6; c++) begin
      near_top[c] = 32'hFFFF_FFFF - 32'(1 + c % 2);
    end
    force dut.counter_q = near_top;
    #0.1 release dut.counter_q;
    for (int c = 0; c < 6; c++) begin
      expect_reg(12'h020 + 12'(4 * c), near_top[c]);
    end

    // Raise every event three times, one more than the room left
    for (int c = 0; c < 6; c++) begin
      repeat (3) begin
        @(negedge clk);
        evt = '0;
        case (c)
          0: evt.line_done = 1'b1;
          1: evt.line_aborted = 1'b1;
          2: evt.trig_ignored = 1'b1;
          3: evt.line_out = 1'b1;
          4: evt.line_marked = 1'b1;
          default: evt.line_dropped = 1'b1;
        endcase
      end
      @(negedge clk);
      evt = '0;
      expect_reg(12'h020 + 12'(4 * c), 32'hFFFF_FFFF);
    end

    // Held at the top while events go on
    for (int c = 0; c < 6; c++) begin
      @(negedge clk);
      evt = '{line_done: 1'b1, line_aborted: 1'b1, trig_ignored: 1'b1, line_out: 1'b1,
              line_marked: 1'b1, line_dropped: 1'b1, default: '0};
    end
    @(negedge clk);
    evt = '0;
    for (int c = 0; c < 6; c++) begin
      expect_reg(12'h020 + 12'(4 * c), 32'hFFFF_FFFF);
    end
    end_test();

    begin_test("setup_cycles");
    @(negedge clk);
    setup_rsp = '{done: 1'b1, set_sel: 1'b1, cycles: 16'd613};
    @(negedge clk);
    setup_rsp = '0;
    expect_reg(12'h01C, 32'd613);
    end_test();

    begin_test("tables");
    index = table_writes;
    write_reg(12'h400 + 12'h3F0 + 12'h8, 32'hCAFE_F00D, 1'b0);
    write_reg(12'h800 + 12'h200 + 12'h1FC, 32'h0000_7FFF, 1'b0);
    write_reg(12'hC00 + 12'hFC, 32'h0000_4000, 1'b0);
    write_reg(12'hD00 + 12'h80 + 12'h78, 32'h0000_C001, 1'b0);
    check(table_writes == index + 4, "table writes forwarded");
    check(table_mem[TAB_ELEM][254] == 32'hCAFE_F00D, "element index 4*63+2");
    check(table_mem[TAB_WIN][255] == 32'h7FFF, "window index 128*1+127");
    check(table_mem[TAB_COEF][63] == 32'h4000, "coefficient index 63");
    check(table_mem[TAB_FIR][62] == 32'hC001, "FIR index 32*1+30");
    expect_reg(12'h400 + 12'h3F8, 32'hCAFE_F00D);
    expect_reg(12'h800 + 12'h3FC, 32'h7FFF);
    expect_reg(12'hC00 + 12'hFC, 32'h4000);
    expect_reg(12'hDF8, 32'hC001);
    end_test();

    begin_test("table_protection");
    index = table_writes;
    table_use = '{lines: 4'd0, any: 1'b1, win_bank: 2'b10, fir_bank: 2'b01};
    write_reg(12'h400, 32'h1, 1'b1);
    write_reg(12'hC00, 32'h1, 1'b1);
    write_reg(12'hA00, 32'h1, 1'b1);
    write_reg(12'h800, 32'h1, 1'b0);
    write_reg(12'hD00, 32'h1, 1'b1);
    write_reg(12'hD80, 32'h1, 1'b0);
    check(table_writes == index + 2, "writes to free banks only");
    expect_reg(12'hA00, 32'h0);
    expect_reg(12'h400, 32'h0);
    expect_reg(12'h800, 32'h1);
    table_use = '{lines: 4'd0, any: 1'b1, win_bank: 2'b01, fir_bank: 2'b10};
    write_reg(12'h804, 32'h1, 1'b1);
    write_reg(12'hA04, 32'h1, 1'b0);
    write_reg(12'hD84, 32'h1, 1'b1);
    write_reg(12'hD04, 32'h1, 1'b0);
    check(table_writes == index + 4, "bank protection follows the use");
    expect_reg(12'h00C, 32'h0000_1300);
    table_use = '0;
    write_reg(12'h400, 32'h2, 1'b0);
    expect_reg(12'h400, 32'h2);
    end_test();

    begin_test("status");
    queue_count = 2'd2;
    table_use   = '{lines: 4'd6, any: 1'b1, win_bank: 2'b11, fir_bank: 2'b10};
    expect_reg(12'h00C, 32'h0000_1762);
    queue_count = 2'd0;
    table_use   = '0;
    end_test();

    begin_test("reset_mid_traffic");
    write_reg(12'h014, 32'h3FF, 1'b0);
    write_reg(12'h11C, 32'h1234_5678, 1'b0);
    @(negedge clk);
    evt.flag = 10'h3;
    evt.line_done = 1'b1;
    @(negedge clk);
    evt = '0;
    psel = 1'b1;
    paddr = 12'h11C;
    pwrite = 1'b1;
    pwdata = 32'hFFFF_FFFF;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(posedge clk);
    #0.1 check(!pready && !irq, "pready or irq during reset");
    repeat (2) @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    expect_reg(12'h11C, 32'h0);
    expect_reg(12'h010, 32'h0);
    expect_reg(12'h014, 32'h0);
    expect_reg(12'h020, 32'h0);
    expect_reg(12'h018, 32'd512);
    check(!irq, "irq after reset");
    end_test();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register file unit test failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "register file unit test timed out");
  end

endmodule
