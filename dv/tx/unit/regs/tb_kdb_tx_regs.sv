// Transmit register file testbench

`timescale 1ns / 1ps

module tb_kdb_tx_regs;
  import kdb_tx_pkg::*;

  parameter int SEED = 1;
  parameter int WAVE_WRITES = 2000;

  localparam kdb_tx_cfg_t CFG = KDB_TX_CFG;
  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int ACC_W1C = 2;
  localparam int ACC_WO = 3;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int TRACE = 256;
  localparam logic [1:0] POSITION = 2'd2;
  localparam logic [31:0] VERSION_1_0 = 32'h0000_0100;
  localparam int UNMAPPED_COUNT = 20;
  localparam logic [11:0] UNMAPPED[UNMAPPED_COUNT] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h070,
      12'h03C,
      12'h050,
      12'h05C,
      12'h06C,
      12'h07C,
      12'h09C,
      12'h0FC,
      12'h120,
      12'h3FC,
      12'h40C,
      12'h7FC,
      12'h805,
      12'hC00,
      12'hD10,
      12'hFFC,
      12'h11E
  };

  `include "regmap_expect.svh"

  // Connect the ports
  logic                                                   clk = 1'b0;
  logic                                                   rst_n = 1'b0;
  logic                                                   sync_master = 1'b1;
  logic                                                   fault = 1'b0;
  logic                                                   tx_active = 1'b0;
  logic                                                   halt_in = 1'b0;
  logic                                                   ready_in = 1'b0;
  logic                                                   psel = 1'b0;
  logic                                                   penable = 1'b0;
  logic                                                   pwrite = 1'b0;
  logic               [       APB_AW-1:0]                 paddr = '0;
  logic               [       APB_DW-1:0]                 pwdata = '0;
  logic               [     APB_DW/8-1:0]                 pstrb = '0;
  logic               [       APB_DW-1:0]                 prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  kdb_tx_ctrl_t                                           ctrl;
  kdb_tx_seq_status_t                                     status = '0;
  kdb_tx_evt_t                                            evt = '0;
  kdb_tx_fetch_req_t                                      fetch_req = '0;
  kdb_tx_fetch_rsp_t                                      fetch_rsp;
  kdb_tx_ram_req_t                                        ram_req            [CFG.pages];
  kdb_tx_ram_rsp_t                                        ram_rsp            [CFG.pages];
  kdb_tx_elem_req_t                                       elem_req = '0;
  kdb_tx_elem_rsp_t                                       elem_rsp;
  kdb_tx_run_t        [CFG.waveforms-1:0][  CFG.runs-1:0] wave;
  logic               [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len;
  logic               [    ON_TIME_W-1:0]                 on_time;
  logic                                                   irq;

  always #1.25 clk = ~clk;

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
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .position   (POSITION),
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
      .pprot      (3'b000),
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

  // Count cycles at rising edges
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Model the event pages
  logic [DESC_W-1:0] page_mem   [CFG.pages][CFG.events];
  int                ram_writes;

  for (genvar p = 0; p < CFG.pages; p++) begin : g_ram
    always @(posedge clk) begin
      if (ram_req[p].ce) begin
        ram_rsp[p].rdata <= page_mem[p][ram_req[p].addr];
        if (ram_req[p].we) begin
          page_mem[p][ram_req[p].addr] <= ram_req[p].wdata;
          ram_writes <= ram_writes + 1;
        end
      end
    end
  end

  // Trace registered outputs
  kdb_tx_ctrl_t                                     ctrl_trace    [TRACE];
  logic                                             irq_trace     [TRACE];
  logic         [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len_trace[TRACE];
  logic         [    CFG.pages-1:0]                 ce_trace      [TRACE];

  always @(negedge clk) begin
    ctrl_trace[cycle%TRACE]     <= ctrl;
    irq_trace[cycle%TRACE]      <= irq;
    wave_len_trace[cycle%TRACE] <= wave_len;
  end

  // Trace the RAM enables
  always @(posedge clk) begin
    for (int p = 0; p < CFG.pages; p++) ce_trace[cycle%TRACE][p] <= ram_req[p].ce;
  end

  // Count control pulses
  int run_sets;
  int aborts;
  int flips;

  always @(posedge clk) begin
    if (ctrl.run_set) run_sets <= run_sets + 1;
    if (ctrl.abort_request) aborts <= aborts + 1;
    if (ctrl.flip) flips <= flips + 1;
  end

  // Keep the results
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("  FAIL %s: %s", test_name, what);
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
      $display("pass %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", test_name, errors);
    end
  endtask

  // Drive one APB access
  int setup_cycle;
  int ready_cycle;
  int last_waits;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error, input logic [3:0] strobe = 4'hF,
                     input int waits_expected = 1);
    int waits;
    psel        = 1'b1;
    penable     = 1'b0;
    pwrite      = write;
    paddr       = addr;
    pwdata      = data;
    pstrb       = write ? strobe : 4'h0;
    setup_cycle = cycle;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (!pready && waits < 8) begin
      waits++;
      @(negedge clk);
    end
    waits       = cycle - setup_cycle - 1;
    ready_cycle = cycle;
    last_waits  = waits;
    check(pready, $sformatf("access to %03x never completed", addr));
    check(waits == waits_expected, $sformatf(
          "access to %03x took %0d wait states, expected %0d", addr, waits, waits_expected));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0, input logic [3:0] strobe = 4'hF,
                           input int waits_expected = 1);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, rdata, error, strobe, waits_expected);
    check(error == expect_error, $sformatf(
          "write %03x = %08x: pslverr %0b, expected %0b", addr, data, error, expect_error));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic error;
    apb(1'b0, addr, '0, data, error);
    check(error == expect_error, $sformatf(
          "read %03x: pslverr %0b, expected %0b", addr, error, expect_error));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    check(data == value, $sformatf("%s read %03x = %08x, expected %08x", what, addr, data, value));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Pulse sequencer events
  task automatic pulse(input kdb_tx_evt_t value);
    evt = value;
    @(negedge clk);
    evt = '0;
  endtask

  // Reset the register file
  // The reset is released just after a rising edge, as the synchronizer does.
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Model the tables
  logic [11:0] wave_model    [CFG.waveforms] [CFG.runs];
  logic [25:0] elem_x_model  [ CFG.elements];
  logic [25:0] elem_z_model  [ CFG.elements];
  logic        elem_off_model[ CFG.elements];
  logic [31:0] staging_model [   DESC_WORDS];

  function automatic int model_length(input int bank);
    int total = 0;
    for (int r = 0; r < CFG.runs; r++) begin
      if (wave_model[bank][r][11:10] == 2'd3) break;
      total += int'(wave_model[bank][r][9:0]) + 1;
    end
    return total;
  endfunction

  function automatic logic [31:0] sign_extend(input logic [25:0] value);
    return {{6{value[25]}}, value};
  endfunction

  function automatic logic [11:0] wave_addr(input int bank, input int run);
    return T_WAVE_OFFSET + 12'(bank * T_WAVE_BANK_STRIDE + run * T_WAVE_STRIDE);
  endfunction

  function automatic logic [11:0] elem_addr(input int entry, input int word);
    return T_ELEM_OFFSET + 12'(entry * T_ELEM_STRIDE + 4 * word);
  endfunction

  function automatic logic [11:0] desc_addr(input int word);
    return T_DESC_OFFSET + 12'(word * T_DESC_STRIDE);
  endfunction

  function automatic logic [31:0] reference(input int page, input int index);
    return {23'd0, 1'(page), 8'(index)};
  endfunction

  function automatic logic [DESC_W-1:0] staging_word();
    logic [DESC_W-1:0] value;
    for (int w = 0; w < DESC_WORDS; w++) value[32*w+:32] = staging_model[w];
    return value;
  endfunction

  // Read every register
  task automatic register_image(output logic [31:0] image[REGS + DESC_WORDS]);
    logic error;
    for (int i = 0; i < REGS; i++) apb(1'b0, REG_ADDR[i], '0, image[i], error);
    for (int w = 0; w < DESC_WORDS; w++) apb(1'b0, desc_addr(w), '0, image[REGS+w], error);
  endtask

  // Read the element port
  task automatic check_elem_port(input string what);
    for (int e = 0; e < CFG.elements; e++) begin
      elem_req.valid = 1'b1;
      elem_req.index = ELEM_W'(e);
      @(negedge clk);
      check(
          elem_rsp.valid && int'(elem_rsp.index) == e && elem_rsp.entry.x == elem_x_model[e]
            && elem_rsp.entry.z == elem_z_model[e]
            && elem_rsp.entry.disable_element == elem_off_model[e],
          $sformatf("%s: element port entry %0d", what, e));
    end
    elem_req = '0;
    @(negedge clk);
    check(!elem_rsp.valid, "element port valid without a request");
  endtask

  // Compare the tables
  task automatic check_tables(input string what);
    logic [31:0] data;
    for (int b = 0; b < CFG.waveforms; b++) begin
      for (int r = 0; r < CFG.runs; r++) begin
        check(wave[b][r] == wave_model[b][r], $sformatf("%s: wave_o[%0d][%0d]", what, b, r));
      end
      check(int'(wave_len[b]) == model_length(b), $sformatf("%s: wave_len_o[%0d]", what, b));
    end
    check_elem_port(what);
  endtask

  // Fetch one descriptor
  task automatic fetch(input int page, input int index);
    logic [DESC_W-1:0] expected;
    expected        = page_mem[page][index];
    fetch_req.valid = 1'b1;
    fetch_req.page  = PAGE_W'(page);
    fetch_req.index = EVENT_W'(index);
    @(negedge clk);
    fetch_req = '0;
    check(fetch_rsp.valid && fetch_rsp.desc == expected, $sformatf(
          "fetch of page %0d index %0d", page, index));
    @(negedge clk);
    check(!fetch_rsp.valid, "fetch response longer than a cycle");
  endtask

  // Meet a fetch
  // The fetch falls in the first cycle of the access phase.
  task automatic meet(input bit readback, input int page, input int index, input int fetch_page,
                      input int fetch_index, input bit expect_error, input int waits_expected);
    logic [DESC_W-1:0] fetched;
    fetched = page_mem[fetch_page][fetch_index];
    fork
      write_reg(readback ? A_READBACK : A_COMMIT, reference(page, index), expect_error, 4'hF,
                waits_expected);
      begin
        @(negedge clk);
        fetch_req.valid = 1'b1;
        fetch_req.page  = PAGE_W'(fetch_page);
        fetch_req.index = EVENT_W'(fetch_index);
        @(negedge clk);
        fetch_req = '0;
        check(fetch_rsp.valid && fetch_rsp.desc == fetched, $sformatf(
              "fetch of page %0d index %0d beside the host access", fetch_page, fetch_index));
      end
    join
  endtask

  // Draw a waveform run
  function automatic logic [11:0] random_run();
    logic [1:0] level;
    logic [9:0] length;
    level = 2'($urandom_range(0, 9) < 2 ? 3 : $urandom_range(0, 2));
    case ($urandom_range(
        0, 3
    ))
      0: length = 10'd0;
      1: length = 10'd1023;
      default: length = 10'($urandom);
    endcase
    return {level, length};
  endfunction

  // Find the first end code
  function automatic int first_end(input int bank);
    for (int r = 0; r < CFG.runs; r++) begin
      if (wave_model[bank][r][11:10] == 2'd3) return r;
    end
    return CFG.runs;
  endfunction

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("watchdog");
    $finish;
  end

  initial begin
    logic [31:0] data;
    logic [31:0] image_before [REGS + DESC_WORDS];
    logic [31:0] image_after  [REGS + DESC_WORDS];
    logic        error;
    int          count_before;
    int          start;

    void'($urandom(SEED));
    ram_writes = 0;
    run_sets = 0;
    aborts = 0;
    flips = 0;
    foreach (page_mem[p, i]) begin
      for (int w = 0; w < DESC_WORDS; w++) page_mem[p][i][32*w+:32] = $urandom;
    end
    foreach (wave_model[b, r]) wave_model[b][r] = 12'hC00;
    foreach (elem_x_model[e]) begin
      elem_x_model[e]   = '0;
      elem_z_model[e]   = '0;
      elem_off_model[e] = 1'b0;
    end
    foreach (staging_model[w]) staging_model[w] = '0;
    $display("transmit register file test, seed %0d", SEED);

    // Hold outputs in reset
    begin_test("reset_outputs");
    idle(1);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = A_ID;
    idle(1);
    penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check(!pready && !irq && ctrl == '0 && !fetch_rsp.valid && !elem_rsp.valid,
            "an output left its reset value in reset");
      check(ram_req[0].ce == 1'b0 && ram_req[1].ce == 1'b0, "page RAM enabled in reset");
    end
    psel    = 1'b0;
    penable = 1'b0;
    end_test();

    // Access right after reset
    begin_test("first_cycle_after_reset");
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(negedge clk);
    start = cycle;
    apb(1'b0, A_ID, '0, data, error);
    check(setup_cycle == start, "setup phase not in the first cycle after reset");
    check(!error && data == REG_RESET[0], $sformatf("ID read %08x right after reset", data));
    reset_dut();
    start = cycle;
    apb(1'b0, A_VERSION, '0, data, error);
    check(setup_cycle == start, "VERSION setup phase not in the first cycle after reset");
    check(!error && data == VERSION_1_0, $sformatf("VERSION read %08x right after reset", data));
    reset_dut();
    start = cycle;
    write_reg(A_FRAMES, 32'h0000_1234);
    check(setup_cycle == start, "write setup phase not in the first cycle after reset");
    expect_reg(A_FRAMES, 32'h0000_1234, "FRAMES written right after reset");
    check(ctrl.frames == 16'h1234, "ctrl_o.frames");
    reset_dut();
    end_test();

    // Read the reset values
    begin_test("reset_values");
    for (int i = 0; i < REGS; i++) begin
      read_reg(REG_ADDR[i], data);
      check(data == REG_RESET[i], $sformatf(
            "%s = %08x, expected %08x", REG_NAME[i], data, REG_RESET[i]));
    end
    for (int w = 0; w < T_DESC_ENTRIES; w++) expect_reg(desc_addr(w), T_DESC_RESET, "DESC");
    for (int e = 0; e < T_ELEM_ENTRIES; e++) begin
      for (int w = 0; w < T_ELEM_WORDS; w++) expect_reg(elem_addr(e, w), T_ELEM_RESET, "ELEM");
    end
    for (int b = 0; b < T_WAVE_BANKS; b++) begin
      for (int r = 0; r < T_WAVE_ENTRIES; r++) expect_reg(wave_addr(b, r), T_WAVE_RESET, "WAVE");
    end
    check(ctrl == '0, "ctrl_o at reset");
    check(int'(on_time) == int'(REG_RESET[11]), "on_time_o at reset");
    check_tables("reset");
    end_test();

    // Check every access type
    begin_test("access_types");
    for (int i = 0; i < REGS; i++) begin
      logic [31:0] pattern;
      pattern = $urandom;
      case (int'(REG_ACCESS[i]))
        ACC_RW: begin
          if (REG_NAME[i] == "CTRL") pattern[0] = 1'b1;
          write_reg(REG_ADDR[i], pattern);
          expect_reg(REG_ADDR[i], pattern & REG_MASK[i], REG_NAME[i]);
          write_reg(REG_ADDR[i], REG_RESET[i]);
          expect_reg(REG_ADDR[i], REG_RESET[i], REG_NAME[i]);
        end
        ACC_RO: begin
          write_reg(REG_ADDR[i], pattern, 1'b1);
          expect_reg(REG_ADDR[i], REG_RESET[i], REG_NAME[i]);
        end
        ACC_W1C: begin
          pulse('{flag: '1, default: '0});
          expect_reg(REG_ADDR[i], REG_MASK[i], "all flags set");
          write_reg(REG_ADDR[i], pattern);
          expect_reg(REG_ADDR[i], REG_MASK[i] & ~pattern, "flags after W1C");
          write_reg(REG_ADDR[i], '1);
          expect_reg(REG_ADDR[i], '0, "flags cleared");
        end
        default: begin
          write_reg(REG_ADDR[i], '0);
          expect_reg(REG_ADDR[i], '0, REG_NAME[i]);
        end
      endcase
    end
    check(run_sets == 1 && aborts == 0 && flips == 0, "control pulses of the access test");
    end_test();

    // Refuse partial writes
    begin_test("partial_writes");
    register_image(image_before);
    count_before = ram_writes;
    for (int i = 0; i < REGS; i++) begin
      logic [3:0] strobe;
      strobe = 4'($urandom_range(0, 14));
      write_reg(REG_ADDR[i], '1, 1'b1, strobe);
    end
    write_reg(desc_addr(3), 32'h1234_5678, 1'b1, 4'b0111);
    write_reg(elem_addr(5, 0), 32'h1, 1'b1, 4'b1110);
    write_reg(wave_addr(2, 7), 32'h001, 1'b1, 4'b0001);
    write_reg(A_COMMIT, reference(0, 9), 1'b1, 4'b1011);
    write_reg(A_READBACK, reference(1, 9), 1'b1, 4'b0000);
    register_image(image_after);
    check(image_before == image_after, "a partial write changed a register");
    check(ram_writes == count_before, "a partial COMMIT wrote the event memory");
    check(run_sets == 1 && aborts == 0 && flips == 0, "a partial write pulsed a control");
    check_tables("after partial writes");
    end_test();

    // Refuse unmapped addresses
    begin_test("unmapped");
    register_image(image_before);
    for (int i = 0; i < UNMAPPED_COUNT; i++) begin
      read_reg(UNMAPPED[i], data, 1'b1);
      check(data == '0, $sformatf("unmapped read %03x returned %08x", UNMAPPED[i], data));
      write_reg(UNMAPPED[i], '1, 1'b1);
    end
    register_image(image_after);
    check(image_before == image_after, "an unmapped write changed a register");
    check_tables("after unmapped writes");
    end_test();

    // Fill the element table
    begin_test("element_table");
    repeat (300) begin
      int entry;
      int word;
      logic [31:0] value;
      entry = $urandom_range(0, CFG.elements - 1);
      word  = $urandom_range(0, T_ELEM_WORDS - 1);
      value = $urandom;
      write_reg(elem_addr(entry, word), value);
      case (word)
        0: elem_x_model[entry] = value[25:0];
        1: elem_z_model[entry] = value[25:0];
        default: elem_off_model[entry] = value[0];
      endcase
    end
    for (int e = 0; e < CFG.elements; e++) begin
      expect_reg(elem_addr(e, 0), sign_extend(elem_x_model[e]), "element x");
      expect_reg(elem_addr(e, 1), sign_extend(elem_z_model[e]), "element z");
      expect_reg(elem_addr(e, 2), {31'd0, elem_off_model[e]}, "element disable");
    end
    check_elem_port("element table");
    end_test();

    // Follow the waveform lengths
    begin_test("wave_lengths");
    for (int n = 0; n < WAVE_WRITES; n++) begin
      int bank;
      int run;
      int previous;
      logic [11:0] value;
      bank = $urandom_range(0, CFG.waveforms - 1);
      run  = $urandom_range(0, CFG.runs - 1);
      if (n % 3 == 0) begin
        run = first_end(bank) + $urandom_range(0, 2) - 1;
        if (run < 0) run = 0;
        if (run >= CFG.runs) run = CFG.runs - 1;
      end
      value = random_run();
      previous = model_length(bank);
      write_reg(wave_addr(bank, run), ($urandom & ~T_WAVE_MASK) | 32'(value));
      wave_model[bank][run] = value;
      check(int'(wave_len_trace[ready_cycle%TRACE][bank]) == previous, $sformatf(
            "WAVE_LEN[%0d] changed in the cycle of the write", bank));
      check(int'(wave_len[bank]) == model_length(bank), $sformatf(
            "write %0d: WAVE_LEN[%0d] = %0d in the next cycle, expected %0d",
            n,
            bank,
            wave_len[bank],
            model_length(
                bank
            )
            ));
      check(wave[bank][run] == value, "wave_o after the write");
      if (n % 16 == 0) begin
        expect_reg(A_WAVE_LEN + 12'(bank * S_WAVE_LEN), 32'(model_length(bank)), "WAVE_LEN");
        expect_reg(wave_addr(bank, run), 32'(value), "run read-back");
      end
    end
    for (int b = 0; b < CFG.waveforms; b++) begin
      for (int r = 0; r < CFG.runs; r++) begin
        write_reg(wave_addr(b, r), 32'h3FF | (b == 3 && r == 40 ? 32'hC00 : 32'h400));
        wave_model[b][r] = 12'h3FF | (b == 3 && r == 40 ? 12'hC00 : 12'h400);
      end
      expect_reg(A_WAVE_LEN + 12'(b * S_WAVE_LEN), 32'(model_length(b)), "longest waveforms");
    end
    $display("  %0d random run writes checked", WAVE_WRITES);
    check(model_length(0) == 65536 && int'(wave_len[0]) == 65536, "64 runs of 1,024 clocks");
    write_reg(wave_addr(3, 40), 32'h000);
    wave_model[3][40] = 12'h000;
    check(int'(wave_len[3]) == 64 * 1024 - 1023, "end code removed at run 40");
    write_reg(wave_addr(1, 0), 32'hC00);
    wave_model[1][0] = 12'hC00;
    check(wave_len[1] == '0, "empty waveform");
    check_tables("wave lengths");
    end_test();

    // Commit and read back
    begin_test("commit_readback");
    repeat (24) begin
      int page;
      int index;
      page  = $urandom_range(0, 1);
      index = $urandom_range(0, CFG.events - 1);
      for (int w = 0; w < DESC_WORDS; w++) begin
        staging_model[w] = $urandom;
        write_reg(desc_addr(w), staging_model[w]);
      end
      for (int w = 0; w < DESC_WORDS; w++) expect_reg(desc_addr(w), staging_model[w], "DESC");
      write_reg(A_COMMIT, reference(page, index) | 32'hFFFF_FE00);
      check(page_mem[page][index] == staging_word(), $sformatf(
            "page %0d index %0d after COMMIT", page, index));
      for (int w = 0; w < DESC_WORDS; w++) write_reg(desc_addr(w), $urandom);
      index = $urandom_range(0, 1) == 0 ? index : $urandom_range(0, CFG.events - 1);
      write_reg(A_READBACK, reference(page, index));
      for (int w = 0; w < DESC_WORDS; w++) begin
        staging_model[w] = page_mem[page][index][32*w+:32];
        expect_reg(desc_addr(w), staging_model[w], "DESC after READBACK");
      end
      expect_reg(A_COMMIT, '0, "COMMIT reads 0");
    end
    fetch(0, 17);
    fetch(1, 200);
    end_test();

    // Meet fetches
    begin_test("meet_fetch");
    for (int w = 0; w < DESC_WORDS; w++) begin
      staging_model[w] = $urandom;
      write_reg(desc_addr(w), staging_model[w]);
    end
    meet(1'b1, 1, 33, 1, 34, 1'b0, 2);
    for (int w = 0; w < DESC_WORDS; w++) begin
      expect_reg(desc_addr(w), page_mem[1][33][32*w+:32], "read-back after a meeting");
      staging_model[w] = page_mem[1][33][32*w+:32];
    end
    meet(1'b1, 0, 5, 1, 5, 1'b0, 1);
    for (int w = 0; w < DESC_WORDS; w++) begin
      expect_reg(desc_addr(w), page_mem[0][5][32*w+:32], "read-back beside the other page");
      staging_model[w] = $urandom;
      write_reg(desc_addr(w), staging_model[w]);
    end
    meet(1'b0, 0, 77, 0, 77, 1'b0, 2);
    check(page_mem[0][77] == staging_word(), "commit after a meeting");
    check(ce_trace[(ready_cycle-2)%TRACE] == 2'b01 && ce_trace[(ready_cycle-1)%TRACE] == 2'b01,
          "page 0 RAM not used in two cycles, fetch then commit");
    meet(1'b0, 1, 78, 0, 78, 1'b0, 1);
    check(page_mem[1][78] == staging_word(), "commit beside a fetch of the other page");
    status.running = 1'b1;
    status.page    = 1'b1;
    count_before   = ram_writes;
    meet(1'b0, 1, 79, 1, 80, 1'b1, 2);
    check(ram_writes == count_before, "refused commit wrote the event memory");
    meet(1'b1, 1, 90, 1, 91, 1'b0, 2);
    for (int w = 0; w < DESC_WORDS; w++) begin
      expect_reg(desc_addr(w), page_mem[1][90][32*w+:32], "read-back of the page in use");
      staging_model[w] = page_mem[1][90][32*w+:32];
    end
    status = '0;
    end_test();

    // Refuse writes by state
    begin_test("refused_writes");
    for (int w = 0; w < DESC_WORDS; w++) begin
      staging_model[w] = $urandom;
      write_reg(desc_addr(w), staging_model[w]);
    end
    status.running = 1'b1;
    status.page    = 1'b0;
    register_image(image_before);
    count_before = ram_writes;
    write_reg(elem_addr(3, 0), 32'h1, 1'b1);
    write_reg(elem_addr(3, 2), 32'h1, 1'b1);
    write_reg(wave_addr(0, 0), 32'h001, 1'b1);
    write_reg(A_PAGE, 32'h1, 1'b1);
    write_reg(A_COMMIT, reference(0, 4), 1'b1);
    write_reg(A_WAVE_LEN, 32'h5, 1'b1);
    check(ram_writes == count_before, "commit to the page in use wrote");
    register_image(image_after);
    check(image_before == image_after, "a refused write changed a register");
    for (int w = 0; w < DESC_WORDS; w++) begin
      staging_model[w] = $urandom;
      write_reg(desc_addr(w), staging_model[w]);
    end
    write_reg(A_COMMIT, reference(1, 4));
    check(page_mem[1][4] == staging_word(), "staging and commit to the other page while running");
    check_tables("while running");
    status.stopping = 1'b1;
    write_reg(A_CTRL, 32'h1, 1'b1);
    check(ctrl.run == 1'b0, "CTRL.run set while stopping");
    status = '0;
    write_reg(A_PAGE, 32'h1);
    expect_reg(A_PAGE, 32'h1, "PAGE while idle");
    fault = 1'b1;
    write_reg(A_CTRL, 32'h1, 1'b1);
    write_reg(A_CTRL, 32'h0);
    fault = 1'b0;
    check(run_sets == 1, "run_set after a refused CTRL.run");
    write_reg(A_CMD, 32'h3, 1'b1);
    write_reg(A_CTRL, 32'h1);
    write_reg(elem_addr(4, 0), 32'h1, 1'b1);
    write_reg(wave_addr(1, 1), 32'h001, 1'b1);
    write_reg(A_PAGE, 32'h0, 1'b1);
    sync_master = 1'b0;
    write_reg(A_CMD, 32'h3, 1'b1);
    sync_master = 1'b1;
    check(aborts == 0 && flips == 0, "a refused CMD pulsed a control");
    write_reg(A_CTRL, 32'h0);
    expect_reg(A_PAGE, 32'h1, "PAGE after refused writes");
    check_tables("after refused writes");
    end_test();

    // Time the control pulses
    begin_test("control_pulses");
    count_before = run_sets;
    write_reg(A_CTRL, 32'h1);
    check(
        !ctrl_trace[ready_cycle%TRACE].run && ctrl.run && ctrl.run_set
          && !ctrl_trace[ready_cycle%TRACE].run_set,
        "run and run_set in w + 1");
    write_reg(A_CTRL, 32'h1);
    check(ctrl.run_set, "run_set again when already running");
    idle(1);
    check(!ctrl.run_set, "run_set longer than a cycle");
    write_reg(A_CMD, 32'h2);
    check(ctrl.flip && !ctrl.abort_request && !ctrl_trace[ready_cycle%TRACE].flip, "flip in w + 1");
    start = cycle;
    pulse('{run_clear: 1'b1, default: '0});
    check(!ctrl.run && ctrl_trace[start%TRACE].run,
          "CTRL.run cleared in the cycle after run_clear");
    fork
      write_reg(A_CTRL, 32'h1);
      begin
        idle(2);
        pulse('{run_clear: 1'b1, default: '0});
      end
    join
    check(ctrl.run && ctrl.run_set, "run_clear beside a write of 1");
    write_reg(A_CTRL, 32'h0);
    write_reg(A_CMD, 32'h1);
    check(ctrl.abort_request && !ctrl.flip && !ctrl_trace[ready_cycle%TRACE].abort_request,
          "abort_request in w + 1 while idle");
    idle(1);
    check(run_sets == count_before + 3 && flips == 1 && aborts == 1, $sformatf(
          "pulse counts: run_set %0d, flip %0d, abort %0d", run_sets - count_before, flips, aborts
          ));
    write_reg(A_FRAME_FIRST, 32'hAB);
    write_reg(A_FRAMES, 32'h0001_0007);
    write_reg(A_ON_TIME, 32'h0000_0123);
    write_reg(A_PAGE, 32'h0);
    check(
        ctrl.frame_first == 8'hAB && ctrl.frames == 16'h0007 && on_time == 16'h0123
          && ctrl.page == 1'b0,
        "run settings at ctrl_o and on_time_o");
    status.running = 1'b1;
    status.page    = 1'b1;
    idle(1);
    check(ctrl.page == 1'b1, "PAGE follows the page in use");
    expect_reg(A_PAGE, 32'h1, "PAGE while running");
    status = '0;
    end_test();

    // Show the status
    begin_test("status");
    repeat (40) begin
      logic [9:0] bits;
      bits                = 10'($urandom);
      status.running      = bits[0];
      status.armed        = bits[1];
      status.delays_ready = bits[2];
      status.flip_pending = bits[3];
      status.page         = bits[4];
      tx_active           = bits[5];
      fault               = bits[6];
      halt_in             = bits[7];
      ready_in            = bits[8];
      status.stopping     = bits[9];
      status.ready        = 1'($urandom);
      expect_reg(A_STATUS, 32'(bits), "STATUS");
    end
    status    = '0;
    tx_active = 1'b0;
    fault     = 1'b0;
    halt_in   = 1'b0;
    ready_in  = 1'b0;
    end_test();

    // Clear flags
    begin_test("w1c");
    pulse('{flag: 10'h2A5, default: '0});
    expect_reg(A_FLAGS, 32'h2A5);
    write_reg(A_FLAGS, 32'h0F0);
    expect_reg(A_FLAGS, 32'h205);
    for (int f = 0; f < FLAGS; f++) begin
      write_reg(A_FLAGS, '1);
      pulse('{flag: 10'(1 << f) | 10'(1 << ((f + 1) % FLAGS)), default: '0});
      fork
        write_reg(A_FLAGS, 32'(1 << f) | 32'(1 << ((f + 1) % FLAGS)));
        begin
          idle(2);
          check(pready, "W1C not in its pready cycle");
          pulse('{flag: 10'(1 << f), default: '0});
        end
      join
      expect_reg(A_FLAGS, 32'(1 << f), "flag set in the cycle of its W1C");
    end
    write_reg(A_FLAGS, '1);
    expect_reg(A_FLAGS, '0);
    end_test();

    // Time the interrupt
    begin_test("irq");
    write_reg(A_IRQ_MASK, 32'h100);
    start = cycle;
    pulse('{flag: 10'h0FF, default: '0});
    idle(3);
    for (int c = 0; c < 4; c++) check(!irq_trace[(start+c)%TRACE], "irq from a masked flag");
    write_reg(A_IRQ_MASK, 32'h004);
    check(!irq, "irq in the cycle of the mask write");
    idle(1);
    check(irq, "irq in the cycle after the mask enables a set flag");
    write_reg(A_FLAGS, '1);
    check(irq, "irq low in the cycle the flag clears");
    idle(1);
    check(!irq, "irq high in the cycle after the flag clears");
    write_reg(A_IRQ_MASK, 32'h3FF);
    start = cycle;
    pulse('{flag: 10'h200, default: '0});
    check(!irq, "irq in the cycle the flag is set");
    idle(1);
    check(!irq_trace[start%TRACE] && irq && cycle == start + 2,
          "irq two cycles after the event, one after the flag");
    check(irq, "irq held while the flag is set");
    write_reg(A_FLAGS, '1);
    write_reg(A_IRQ_MASK, '0);
    end_test();

    // Count events and halts
    begin_test("counters");
    repeat (7) pulse('{event_started: 1'b1, default: '0});
    repeat (3) pulse('{frame_started: 1'b1, default: '0});
    repeat (5) pulse('{saturated: 1'b1, default: '0});
    for (int c = 0; c < HALT_CAUSES; c++) begin
      repeat (c + 1) pulse('{halt: 1'b1, halt_cause: CAUSE_W'(c), default: '0});
    end
    expect_reg(A_EVENTS, 32'd7, "EVENTS");
    expect_reg(A_FRAMES_STARTED, 32'd3, "FRAMES_STARTED");
    expect_reg(A_SATURATED, 32'd5, "SATURATED");
    for (int c = 0; c < HALT_CAUSES; c++) begin
      expect_reg(A_HALTS + 12'(c * S_HALTS), 32'(c + 1), "HALTS");
    end
    pulse('{halt: 1'b1, halt_cause: 3'd5, halt_page: 1'b1, halt_index: 8'hC7, default: '0});
    expect_reg(A_HALT_EVENT, 32'h0000_D1C7, "HALT_EVENT");
    fork
      begin
        apb(1'b0, A_EVENTS, '0, data, error);
        check(data == 32'd7, $sformatf("EVENTS read beside its increment %0d", data));
      end
      begin
        idle(1);
        pulse('{event_started: 1'b1, default: '0});
      end
    join
    expect_reg(A_EVENTS, 32'd8, "EVENTS after the increment");
    end_test();

    // Saturate the counters
    // Each counter is deposited near the top, because 2^32 events take too long.
    begin_test("counter_saturation");
    force dut.g_count[0].count_q = 32'hFFFF_FFFD;
    force dut.g_count[1].count_q = 32'hFFFF_FFFD;
    force dut.g_count[2].count_q = 32'hFFFF_FFFD;
    force dut.g_count[3].count_q = 32'hFFFF_FFFD;
    force dut.g_count[4].count_q = 32'hFFFF_FFFD;
    force dut.g_count[5].count_q = 32'hFFFF_FFFD;
    force dut.g_count[6].count_q = 32'hFFFF_FFFD;
    force dut.g_count[7].count_q = 32'hFFFF_FFFD;
    force dut.g_count[8].count_q = 32'hFFFF_FFFD;
    force dut.g_count[9].count_q = 32'hFFFF_FFFD;
    idle(1);
    release dut.g_count[0].count_q;
    release dut.g_count[1].count_q;
    release dut.g_count[2].count_q;
    release dut.g_count[3].count_q;
    release dut.g_count[4].count_q;
    release dut.g_count[5].count_q;
    release dut.g_count[6].count_q;
    release dut.g_count[7].count_q;
    release dut.g_count[8].count_q;
    release dut.g_count[9].count_q;
    for (int n = 0; n < 6; n++) begin
      for (int c = 0; c < HALT_CAUSES; c++) begin
        pulse('{event_started: 1'b1, frame_started: 1'b1, saturated: 1'b1, halt: 1'b1,
              halt_cause: CAUSE_W'(c), default: '0});
      end
    end
    expect_reg(A_EVENTS, '1, "EVENTS at the top");
    expect_reg(A_FRAMES_STARTED, '1, "FRAMES_STARTED at the top");
    expect_reg(A_SATURATED, '1, "SATURATED at the top");
    for (int c = 0; c < HALT_CAUSES; c++) begin
      expect_reg(A_HALTS + 12'(c * S_HALTS), '1, "HALTS at the top");
    end
    end_test();

    // Reset again
    begin_test("reset_again");
    count_before = ram_writes;
    reset_dut();
    for (int i = 0; i < REGS; i++) begin
      read_reg(REG_ADDR[i], data);
      check(data == REG_RESET[i], $sformatf("%s = %08x after reset", REG_NAME[i], data));
    end
    foreach (wave_model[b, r]) wave_model[b][r] = 12'hC00;
    foreach (elem_x_model[e]) begin
      elem_x_model[e]   = '0;
      elem_z_model[e]   = '0;
      elem_off_model[e] = 1'b0;
    end
    check_tables("after reset");
    check(ram_writes == count_before, "reset wrote the event memory");
    fetch(0, 77);
    end_test();

    $display("%0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("register file test failed");
    $finish;
  end

endmodule
