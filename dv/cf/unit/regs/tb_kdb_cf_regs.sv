// Color-flow register file testbench

`timescale 1ns / 1ps

module tb_kdb_cf_regs;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int RANDOM_OPS = 4000;

  localparam kdb_cf_cfg_t CFG = KDB_CF_CFG;
  localparam int ACC_RO = 0;
  localparam int ACC_RW = 1;
  localparam int ACC_W1C = 2;
  localparam int PAGES = 2;
  localparam int ENTRIES = 256;
  localparam int COUNTERS = 9;
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int UNMAPPED_COUNT = 16;
  localparam logic [11:0] UNMAPPED[UNMAPPED_COUNT] = '{
      12'h001,
      12'h002,
      12'h003,
      12'h01C,
      12'h034,
      12'h03C,
      12'h064,
      12'h07C,
      12'h080,
      12'h0FC,
      12'h200,
      12'h3FC,
      12'h406,
      12'h801,
      12'hC00,
      12'hFFC
  };

  `include "regmap_expect.svh"

  // Connect the ports
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              psel = 1'b0;
  logic              penable = 1'b0;
  logic              pwrite = 1'b0;
  logic [      11:0] paddr = '0;
  logic [      31:0] pwdata = '0;
  logic [       3:0] pstrb = '0;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  kdb_cf_settings_t  settings;
  kdb_cf_coef_req_t  coef_req = '0;
  kdb_cf_coef_rsp_t  coef_rsp;
  kdb_cf_page_evt_t  ingest_page = '0;
  kdb_cf_page_evt_t  clutter_page = '0;
  kdb_cf_events_t    events = '0;
  kdb_cf_status_t    status = '0;
  logic              irq;

  always #1.25 clk = ~clk;

  kdb_cf_regs #(
      .CFG       (CFG),
      .settings_t(kdb_cf_settings_t),
      .coef_req_t(kdb_cf_coef_req_t),
      .coef_rsp_t(kdb_cf_coef_rsp_t),
      .page_evt_t(kdb_cf_page_evt_t),
      .events_t  (kdb_cf_events_t),
      .status_t  (kdb_cf_status_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (3'b000),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .settings_o    (settings),
      .coef_req_i    (coef_req),
      .coef_rsp_o    (coef_rsp),
      .ingest_page_i (ingest_page),
      .clutter_page_i(clutter_page),
      .events_i      (events),
      .status_i      (status),
      .irq_o         (irq)
  );

  // Count cycles at rising edges
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Keep the results
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name = "reset";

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

  // Model the register file
  logic                  m_run;
  logic [ 4:0]           m_rounds;
  logic [ 4:0]           m_rows;
  logic [ 3:0]           m_lines;
  logic [ 2:0]           m_beams;
  logic [10:0]           m_gates;
  logic [ 3:0]           m_window;
  logic [15:0]           m_hold;
  logic                  m_page_sel;
  logic [15:0]           m_threshold;
  logic [11:0]           m_flags;
  logic [11:0]           m_irq_mask;
  logic                  m_irq;
  logic [31:0]           m_count          [COUNTERS];
  logic [15:0]           m_coef           [   PAGES] [ENTRIES];
  int                    m_use            [   PAGES];
  kdb_cf_events_t        m_events_q;

  // Write judged by the bus task, applied at the end of its ready cycle
  logic                  w_apply = 1'b0;
  logic [11:0]           w_addr = '0;
  logic [31:0]           w_data = '0;
  logic                  w_run_flag = 1'b0;
  logic                  w_page_flag = 1'b0;

  function automatic bit model_idle();
    return !m_run && m_use[0] == 0 && m_use[1] == 0 && !status.pipe_busy && !status.filling
        && !status.holding && !status.discarding && !status.armed && status.buffer_state == '0;
  endfunction

  function automatic bit settings_valid();
    int n = int'(m_rounds);
    int m = int'(m_rows);
    int l = int'(m_lines);
    int b = int'(m_beams);
    int d = int'(m_gates);
    int w = int'(m_window);
    return n >= 2 && n <= 16 && m >= 2 && m <= n && m <= CFG.lanes && l >= 1 && l <= 8
        && b >= 1 && b <= 4 && d >= 8 && d <= 1024 && w >= 1 && w <= 8
        && n * l * b * d <= CFG.capacity;
  endfunction

  function automatic bit page_claimed(input int page);
    return (ingest_page.claim && int'(ingest_page.page) == page)
        || (clutter_page.claim && int'(clutter_page.page) == page);
  endfunction

  function automatic bit page_locked(input int page);
    return m_use[page] != 0 || page_claimed(page) || (m_run && int'(m_page_sel) == page);
  endfunction

  function automatic int reg_index(input logic [11:0] addr);
    for (int r = 0; r < REGS; r++) if (REG_ADDR[r] == addr) return r;
    return -1;
  endfunction

  function automatic bit is_coef(input logic [11:0] addr);
    return addr[1:0] == 2'b00 && addr >= T_COEF_OFFSET
        && addr < T_COEF_OFFSET + 12'(T_COEF_BANKS * T_COEF_BANK_STRIDE);
  endfunction

  function automatic int coef_page(input logic [11:0] addr);
    return (int'(addr) - int'(T_COEF_OFFSET)) / T_COEF_BANK_STRIDE;
  endfunction

  function automatic int coef_entry(input logic [11:0] addr);
    return ((int'(addr) - int'(T_COEF_OFFSET)) % T_COEF_BANK_STRIDE) / T_COEF_STRIDE;
  endfunction

  // Expected read value in the current cycle
  function automatic logic [31:0] model_read(input logic [11:0] addr);
    int r = reg_index(addr);
    if (is_coef(addr)) begin
      return {{16{m_coef[coef_page(addr)][coef_entry(addr)][15]}},
              m_coef[coef_page(addr)][coef_entry(addr)]};
    end
    if (r < 0) return '0;
    case (REG_NAME[r])
      "ID", "CONFIG", "VERSION": return REG_RESET[r];
      "CTRL": return {31'd0, m_run};
      "STATUS":
      return {18'd0, 1'(m_use[1] != 0), 1'(m_use[0] != 0), status.buffer_state[1],
              status.buffer_state[0], 3'd0, status.discarding, status.holding, status.filling,
              status.armed, model_idle()};
      "FLAGS": return {20'd0, m_flags};
      "IRQ_MASK": return {20'd0, m_irq_mask};
      "SHAPE": return {5'd0, m_beams, 4'd0, m_lines, 3'd0, m_rows, 3'd0, m_rounds};
      "GATES": return {12'd0, m_window, 5'd0, m_gates};
      "HOLD": return {16'd0, m_hold};
      "PAGE_SEL": return {31'd0, m_page_sel};
      "THRESHOLD": return {16'd0, m_threshold};
      default: return m_count[(int'(addr) - int'(A_ENS_DELIVERED)) / 4];
    endcase
  endfunction

  // Judge a write in its ready cycle: 0 accepted, 1 refused
  function automatic bit model_write_bad(input logic [11:0] addr, input logic [31:0] data,
                                         input logic [3:0] strobe, output bit run_flag,
                                         output bit page_flag);
    int r = reg_index(addr);
    run_flag  = 1'b0;
    page_flag = 1'b0;
    if (is_coef(addr)) begin
      if (strobe != 4'hF) return 1'b1;
      if (page_locked(coef_page(addr))) begin
        page_flag = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    end
    if (r < 0) return 1'b1;
    if (strobe != 4'hF) return 1'b1;
    if (REG_ACCESS[r] == 2'(ACC_RO)) return 1'b1;
    case (REG_NAME[r])
      "SHAPE", "GATES", "HOLD": return m_run || !model_idle();
      "CTRL": begin
        if (data[0] && !settings_valid()) begin
          run_flag = 1'b1;
          return 1'b1;
        end
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // Step the model at each rising edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_run       <= 1'b0;
      m_rounds    <= 5'd8;
      m_rows      <= 5'd2;
      m_lines     <= 4'd1;
      m_beams     <= 3'd1;
      m_gates     <= 11'd256;
      m_window    <= 4'd1;
      m_hold      <= 16'd1024;
      m_page_sel  <= 1'b0;
      m_threshold <= '0;
      m_flags     <= '0;
      m_irq_mask  <= '0;
      m_irq       <= 1'b0;
      m_events_q  <= '0;
      for (int c = 0; c < COUNTERS; c++) m_count[c] <= '0;
      for (int p = 0; p < PAGES; p++) begin
        m_use[p] <= 0;
        for (int e = 0; e < ENTRIES; e++) m_coef[p][e] <= '0;
      end
    end else begin
      logic [11:0] set;
      logic [11:0] clear;
      logic [COUNTERS-1:0] step;
      set = '0;
      set[FLAG_SETTINGS] = w_run_flag;
      set[FLAG_PAGE] = w_page_flag;
      set[FLAG_SHORT] = m_events_q.short_line;
      set[FLAG_LONG] = m_events_q.long_line;
      set[FLAG_MARKED] = m_events_q.marked_line;
      set[FLAG_CLOSED] = m_events_q.closed;
      set[FLAG_NO_START] = m_events_q.no_start;
      set[FLAG_TID] = m_events_q.bad_tid;
      set[FLAG_LOST] = m_events_q.lost;
      set[FLAG_STOPPED] = m_events_q.stopped;
      set[FLAG_IDLE_BEAT] = m_events_q.idle_beat;
      set[FLAG_DELIVERED] = m_events_q.delivered;
      clear = w_apply && w_addr == A_FLAGS ? w_data[11:0] : '0;
      m_flags <= (m_flags & ~clear) | set;
      m_irq <= |(m_flags & m_irq_mask);
      m_events_q <= events;
      step = {m_events_q.filled_line, m_events_q.marked_line, m_events_q.long_line,
              m_events_q.short_line, m_events_q.bad_tid || m_events_q.no_start,
              m_events_q.idle_beat, m_events_q.stopped, m_events_q.lost, m_events_q.delivered};
      for (int c = 0; c < COUNTERS; c++) begin
        if (step[c] && m_count[c] != '1) m_count[c] <= m_count[c] + 1;
      end
      for (int p = 0; p < PAGES; p++) begin
        m_use[p] <= m_use[p] + int'(ingest_page.claim && int'(ingest_page.page) == p)
            + int'(clutter_page.claim && int'(clutter_page.page) == p)
            - int'(ingest_page.release_page && int'(ingest_page.page) == p)
            - int'(clutter_page.release_page && int'(clutter_page.page) == p);
      end
      if (w_apply) begin
        if (is_coef(w_addr)) m_coef[coef_page(w_addr)][coef_entry(w_addr)] <= w_data[15:0];
        case (w_addr)
          A_CTRL: m_run <= w_data[0];
          A_IRQ_MASK: m_irq_mask <= w_data[11:0];
          A_SHAPE: begin
            m_rounds <= w_data[4:0];
            m_rows   <= w_data[12:8];
            m_lines  <= w_data[19:16];
            m_beams  <= w_data[26:24];
          end
          A_GATES: begin
            m_gates  <= w_data[10:0];
            m_window <= w_data[19:16];
          end
          A_HOLD: m_hold <= w_data[15:0];
          A_PAGE_SEL: m_page_sel <= w_data[0];
          A_THRESHOLD: m_threshold <= w_data[15:0];
          default: ;
        endcase
      end
    end
  end

  // Compare the outputs in every cycle
  always @(negedge clk) begin
    #0.3;
    if (rst_n) begin
      check(irq == m_irq, $sformatf("cycle %0d: irq %0b, expected %0b", cycle, irq, m_irq));
      check(settings.run == m_run && settings.hold == m_hold && settings.ens.rounds == m_rounds
          && settings.ens.rows == m_rows && settings.ens.lines == m_lines
          && settings.ens.beams == m_beams && settings.ens.gates == m_gates
          && settings.ens.window == m_window && settings.ens.page == m_page_sel
          && settings.ens.threshold == m_threshold,
          $sformatf("cycle %0d: settings out differ from the registers", cycle));
    end else begin
      check(!pready && !irq, $sformatf("cycle %0d: pready or irq high in reset", cycle));
    end
  end

  // Check the column port one cycle after each request
  kdb_cf_coef_req_t coef_req_q = '0;
  logic [15:0]      coef_expect[16];

  always @(negedge clk) begin
    #0.3;
    if (rst_n && coef_req_q.valid) begin
      for (int row = 0; row < 16; row++) begin
        check(coef_rsp.column[row] == coef_expect[row], $sformatf(
              "cycle %0d: column %0d of page %0d row %0d reads %04x, expected %04x", cycle,
              coef_req_q.column, coef_req_q.page, row, coef_rsp.column[row], coef_expect[row]));
      end
    end
  end

  always @(posedge clk) begin
    coef_req_q <= coef_req;
    for (int row = 0; row < 16; row++) begin
      coef_expect[row] <= m_coef[coef_req.page][16*coef_req.column+row];
    end
  end

  // Drive one APB access from a falling edge, and judge it against the model
  int          ready_cycle;
  logic [31:0] last_rdata;
  logic        last_error;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe = 4'hF);
    logic [31:0] expect_data;
    bit expect_error;
    bit run_flag;
    bit page_flag;
    bit bad;
    #0.2;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(negedge clk);
    #0.2;
    penable = 1'b1;
    check(!pready, $sformatf("access to %03x ready without a wait state", addr));
    expect_data = write ? '0 : model_read(addr);
    @(negedge clk);
    #0.2;
    ready_cycle = cycle;
    check(pready, $sformatf("access to %03x took more than one wait state", addr));
    if (write) begin
      bad = model_write_bad(addr, data, strobe, run_flag, page_flag);
      expect_error = bad;
      w_apply = !bad;
      w_addr = addr;
      w_data = data;
      w_run_flag = run_flag;
      w_page_flag = page_flag;
    end else begin
      expect_error = reg_index(addr) < 0 && !is_coef(addr);
    end
    last_rdata = prdata;
    last_error = pslverr;
    check(pslverr == expect_error, $sformatf(
          "%s %03x = %08x strobe %x: pslverr %0b, expected %0b", write ? "write" : "read", addr,
          data, strobe, pslverr, expect_error));
    check(prdata == expect_data, $sformatf(
          "%s %03x: prdata %08x, expected %08x", write ? "write" : "read", addr, prdata,
          expect_data));
    @(negedge clk);
    #0.2;
    w_apply     = 1'b0;
    w_run_flag  = 1'b0;
    w_page_flag = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    apb(1'b1, addr, data, strobe);
  endtask

  task automatic read_reg(input logic [11:0] addr);
    apb(1'b0, addr, '0);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Pulse events and page uses for one cycle from a falling edge
  task automatic pulse_events(input kdb_cf_events_t value);
    events = value;
    @(negedge clk);
    events = '0;
  endtask

  task automatic page_event(input bit ingest, input bit claim, input bit release_page,
                            input bit page);
    kdb_cf_page_evt_t value;
    value.claim = claim;
    value.release_page = release_page;
    value.page = page;
    if (ingest) ingest_page = value;
    else clutter_page = value;
    @(negedge clk);
    ingest_page  = '0;
    clutter_page = '0;
  endtask

  // Reset the register file, released just after a rising edge
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Read every mapped register and check it against the model
  task automatic read_all();
    for (int r = 0; r < REGS; r++) read_reg(REG_ADDR[r]);
  endtask

  function automatic logic [11:0] coef_addr(input int page, input int entry);
    return T_COEF_OFFSET + 12'(page * T_COEF_BANK_STRIDE + entry * T_COEF_STRIDE);
  endfunction

  function automatic logic [31:0] shape_word(input int n, input int m, input int l, input int b);
    return {5'd0, 3'(b), 4'd0, 4'(l), 3'd0, 5'(m), 3'd0, 5'(n)};
  endfunction

  function automatic logic [31:0] gates_word(input int d, input int w);
    return {12'd0, 4'(w), 5'd0, 11'(d)};
  endfunction

  // Stop the run and empty the page uses
  task automatic settle();
    write_reg(A_CTRL, 32'd0);
    status = '0;
    for (int p = 0; p < PAGES; p++) begin
      while (m_use[p] > 0) page_event(1'b0, 1'b0, 1'b1, 1'(p));
    end
    idle(2);
  endtask

  // Test: reset values, pready low in reset, access in the first cycle after it
  task automatic test_reset_values();
    begin_test("reset_values");
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = A_ID;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check(!pready, "pready high in reset during an access");
    end
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(negedge clk);
    read_reg(A_ID);
    check(last_rdata == 32'h4B44_4346, $sformatf("ID reads %08x", last_rdata));
    for (int r = 0; r < REGS; r++) begin
      read_reg(REG_ADDR[r]);
      check(last_rdata == REG_RESET[r], $sformatf(
            "%s reads %08x after reset, map gives %08x", REG_NAME[r], last_rdata, REG_RESET[r]));
    end
    for (int p = 0; p < PAGES; p++) begin
      for (int e = 0; e < ENTRIES; e += 37) read_reg(coef_addr(p, e));
    end
    end_test();
  endtask

  // Test: unmapped addresses, partial strobes, read-only writes
  task automatic test_bus_errors();
    begin_test("bus_errors");
    for (int u = 0; u < UNMAPPED_COUNT; u++) begin
      read_reg(UNMAPPED[u]);
      write_reg(UNMAPPED[u], $urandom());
    end
    for (int r = 0; r < REGS; r++) begin
      for (int s = 0; s < 15; s += 3) write_reg(REG_ADDR[r], $urandom(), 4'(s));
      if (REG_ACCESS[r] == 2'(ACC_RO)) write_reg(REG_ADDR[r], $urandom());
    end
    write_reg(coef_addr(0, 5), 32'h1234, 4'h3);
    write_reg(coef_addr(1, 200), 32'h1234, 4'hE);
    read_all();
    end_test();
  endtask

  // Test: read-write fields and their masks while idle
  task automatic test_fields();
    logic [31:0] value;
    begin_test("fields");
    for (int i = 0; i < 40; i++) begin
      foreach (REG_ADDR[r]) begin
        if (REG_ACCESS[r] == 2'(ACC_RW) && REG_NAME[r] != "CTRL") begin
          value = $urandom();
          write_reg(REG_ADDR[r], value);
          read_reg(REG_ADDR[r]);
          check(last_rdata == (value & REG_MASK[r]), $sformatf(
                "%s reads %08x after writing %08x", REG_NAME[r], last_rdata, value));
        end
      end
    end
    write_reg(A_IRQ_MASK, 32'd0);
    end_test();
  endtask

  // Test: the range checks of RUN, with a RUN write right after each setting
  task automatic run_case(input int n, input int m, input int l, input int b, input int d,
                          input int w);
    write_reg(A_SHAPE, shape_word(n, m, l, b));
    write_reg(A_GATES, gates_word(d, w));
    write_reg(A_CTRL, 32'd1);
    read_reg(A_CTRL);
    write_reg(A_CTRL, 32'd0);
  endtask

  task automatic test_run_checks();
    begin_test("run_checks");
    run_case(16, 14, 1, 4, 256, 5);
    run_case(2, 2, 1, 1, 8, 1);
    run_case(16, 16, 8, 4, 32, 8);
    run_case(16, 16, 8, 4, 33, 8);
    run_case(16, 16, 1, 1, 1024, 1);
    run_case(16, 2, 2, 1, 1024, 1);
    run_case(8, 2, 1, 4, 512, 1);
    run_case(8, 2, 1, 4, 513, 1);
    run_case(1, 2, 1, 1, 8, 1);
    run_case(17, 16, 1, 1, 8, 1);
    run_case(4, 1, 1, 1, 8, 1);
    run_case(4, 5, 1, 1, 8, 1);
    run_case(16, 17, 1, 1, 8, 1);
    run_case(4, 4, 0, 1, 8, 1);
    run_case(4, 4, 9, 1, 8, 1);
    run_case(4, 4, 1, 0, 8, 1);
    run_case(4, 4, 1, 5, 8, 1);
    run_case(4, 4, 1, 1, 7, 1);
    run_case(4, 4, 1, 1, 1025, 1);
    run_case(4, 4, 1, 1, 8, 0);
    run_case(4, 4, 1, 1, 8, 9);
    run_case(31, 31, 15, 7, 2047, 15);
    for (int i = 0; i < 300; i++) begin
      run_case($urandom_range(1, 17), $urandom_range(1, 17), $urandom_range(0, 9),
               $urandom_range(0, 5), $urandom_range(4, 1100), $urandom_range(0, 9));
      if (i % 50 == 0) write_reg(A_FLAGS, 32'hFFF);
    end
    read_reg(A_FLAGS);
    write_reg(A_FLAGS, 32'hFFF);
    end_test();
  endtask

  // Test: shape settings locked while running or busy, the rest open
  task automatic test_settings_lock();
    begin_test("settings_lock");
    write_reg(A_SHAPE, shape_word(4, 3, 2, 2));
    write_reg(A_GATES, gates_word(64, 3));
    write_reg(A_CTRL, 32'd1);
    write_reg(A_SHAPE, shape_word(8, 3, 2, 2));
    write_reg(A_GATES, gates_word(32, 3));
    write_reg(A_HOLD, 32'd77);
    write_reg(A_PAGE_SEL, 32'd1);
    write_reg(A_THRESHOLD, 32'h1234);
    read_all();
    write_reg(A_CTRL, 32'd0);
    for (int bit_index = 0; bit_index < 9; bit_index++) begin
      status = '0;
      case (bit_index)
        0: status.armed = 1'b1;
        1: status.filling = 1'b1;
        2: status.holding = 1'b1;
        3: status.discarding = 1'b1;
        4: status.buffer_state[0] = 2'd1;
        5: status.buffer_state[1] = 2'd2;
        6: status.buffer_state[0] = 2'd3;
        7: status.pipe_busy = 1'b1;
        default: ;
      endcase
      if (bit_index == 8) page_event(1'b1, 1'b1, 1'b0, 1'b1);
      write_reg(A_SHAPE, shape_word(6, 2, 1, 1));
      write_reg(A_GATES, gates_word(100, 2));
      write_reg(A_HOLD, $urandom());
      write_reg(A_THRESHOLD, $urandom());
      read_reg(A_STATUS);
      if (bit_index == 8) page_event(1'b0, 1'b0, 1'b1, 1'b1);
    end
    status = '0;
    idle(1);
    write_reg(A_SHAPE, shape_word(6, 2, 1, 1));
    write_reg(A_GATES, gates_word(100, 2));
    write_reg(A_HOLD, 32'd5);
    read_all();
    end_test();
  endtask

  // Test: every event sets its flag and counter, flags clear by writing one
  task automatic test_flags_counters();
    kdb_cf_events_t value;
    begin_test("flags_counters");
    write_reg(A_IRQ_MASK, 32'hFFF);
    for (int e = 0; e < $bits(kdb_cf_events_t); e++) begin
      value = '0;
      value[e] = 1'b1;
      pulse_events(value);
      idle(3);
      read_reg(A_FLAGS);
      read_all();
      write_reg(A_FLAGS, 32'hFFF);
      idle(2);
    end
    for (int i = 0; i < 400; i++) begin
      value = kdb_cf_events_t'($urandom());
      value.no_start = value.no_start && !value.bad_tid;
      events = value;
      if (i % 7 == 0) begin
        write_reg(A_FLAGS, $urandom());
        events = '0;
        read_reg(A_FLAGS);
        write_reg(A_IRQ_MASK, $urandom());
      end else begin
        @(negedge clk);
      end
    end
    events = '0;
    idle(3);
    read_all();
    end_test();
  endtask

  // Test: set and clear of a flag in one cycle, read of a counter as it steps
  task automatic test_meeting_events();
    kdb_cf_events_t value;
    begin_test("meeting_events");
    write_reg(A_IRQ_MASK, 32'h800);
    for (int offset = 0; offset < 5; offset++) begin
      fork
        write_reg(A_FLAGS, 32'hFFF);
        begin
          value = '0;
          value.delivered = 1'b1;
          value.idle_beat = 1'b1;
          repeat (offset) @(negedge clk);
          pulse_events(value);
        end
      join
      idle(3);
      read_reg(A_FLAGS);
      fork
        read_reg(A_BEATS_IDLE);
        begin
          value = '0;
          value.idle_beat = 1'b1;
          repeat (offset) @(negedge clk);
          pulse_events(value);
        end
      join
      idle(3);
    end
    read_all();
    end_test();
  endtask

  // Test: counters stop at their top value
  task automatic test_saturation();
    kdb_cf_events_t value;
    begin_test("saturation");
    force dut.g_count[3].count_q = 32'hFFFF_FFFC;
    force dut.g_count[8].count_q = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.g_count[3].count_q;
    release dut.g_count[8].count_q;
    m_count[3] = 32'hFFFF_FFFC;
    m_count[8] = 32'hFFFF_FFFE;
    value = '0;
    value.idle_beat = 1'b1;
    value.filled_line = 1'b1;
    for (int i = 0; i < 8; i++) pulse_events(value);
    idle(3);
    read_reg(A_BEATS_IDLE);
    check(last_rdata == 32'hFFFF_FFFF, $sformatf("BEATS_IDLE reads %08x at its top", last_rdata));
    read_reg(A_LINES_FILLED);
    check(last_rdata == 32'hFFFF_FFFF, $sformatf("LINES_FILLED reads %08x at its top",
                                                 last_rdata));
    read_all();
    end_test();
  endtask

  // Test: both filter pages through the bus and the column port
  task automatic test_pages();
    begin_test("pages");
    for (int p = 0; p < PAGES; p++) begin
      for (int e = 0; e < ENTRIES; e++) write_reg(coef_addr(p, e), $urandom());
    end
    for (int p = 0; p < PAGES; p++) begin
      for (int e = 0; e < ENTRIES; e++) read_reg(coef_addr(p, e));
    end
    page_event(1'b1, 1'b1, 1'b0, 1'b0);
    page_event(1'b0, 1'b1, 1'b0, 1'b1);
    for (int i = 0; i < 200; i++) begin
      coef_req.valid = 1'b1;
      coef_req.page = 1'($urandom());
      coef_req.column = 4'($urandom());
      @(negedge clk);
    end
    coef_req = '0;
    idle(2);
    page_event(1'b1, 1'b0, 1'b1, 1'b0);
    page_event(1'b0, 1'b0, 1'b1, 1'b1);
    end_test();
  endtask

  // Test: page writes against claims and releases in the cycles around them
  task automatic page_meeting(input int offset, input bit ingest_release, input bit both);
    fork
      write_reg(coef_addr(1, $urandom_range(0, 255)), $urandom());
      begin
        repeat (offset) @(negedge clk);
        if (both) begin
          ingest_page.release_page = 1'b1;
          ingest_page.page = 1'b1;
          clutter_page.release_page = 1'b1;
          clutter_page.page = 1'b1;
          @(negedge clk);
          ingest_page  = '0;
          clutter_page = '0;
        end else begin
          page_event(ingest_release, 1'b0, 1'b1, 1'b1);
        end
      end
    join
  endtask

  task automatic test_page_lock();
    int refused;
    begin_test("page_lock");
    write_reg(A_SHAPE, shape_word(4, 2, 1, 1));
    write_reg(A_GATES, gates_word(8, 1));
    for (int offset = 0; offset < 5; offset++) begin
      for (int source = 0; source < 3; source++) begin
        page_event(1'b1, 1'b1, 1'b0, 1'b1);
        if (source == 2) page_event(1'b1, 1'b1, 1'b0, 1'b1);
        page_meeting(offset, source == 0, source == 2);
        idle(1);
        check(m_use[1] == 0, "page 1 still counted in use");
        write_reg(coef_addr(1, 3), $urandom());
      end
    end
    for (int offset = 0; offset < 4; offset++) begin
      fork
        write_reg(coef_addr(0, 9), $urandom());
        begin
          repeat (offset) @(negedge clk);
          ingest_page.claim = 1'b1;
          ingest_page.page = 1'b0;
          clutter_page.release_page = 1'b1;
          clutter_page.page = 1'b0;
          @(negedge clk);
          ingest_page  = '0;
          clutter_page = '0;
        end
      join
    end
    page_event(1'b1, 1'b1, 1'b0, 1'b0);
    fork
      write_reg(coef_addr(0, 1), 32'h5555);
      begin
        @(negedge clk);
        page_event(1'b1, 1'b1, 1'b0, 1'b0);
      end
    join
    page_event(1'b0, 1'b0, 1'b1, 1'b0);
    page_event(1'b1, 1'b0, 1'b1, 1'b0);
    write_reg(A_PAGE_SEL, 32'd0);
    write_reg(A_CTRL, 32'd1);
    write_reg(coef_addr(0, 2), 32'h7777);
    write_reg(coef_addr(1, 2), 32'h8888);
    write_reg(A_PAGE_SEL, 32'd1);
    write_reg(coef_addr(0, 2), 32'h9999);
    write_reg(coef_addr(1, 2), 32'hAAAA);
    write_reg(A_CTRL, 32'd0);
    write_reg(coef_addr(1, 2), 32'hBBBB);
    read_reg(A_FLAGS);
    refused = last_rdata[FLAG_PAGE];
    check(refused == 1, "no page flag after refused writes");
    write_reg(A_FLAGS, 32'hFFF);
    read_all();
    end_test();
  endtask

  // Test: random traffic against the model
  task automatic random_op();
    int kind = $urandom_range(0, 99);
    int r;
    if (kind < 30) begin
      r = $urandom_range(0, REGS - 1);
      if (REG_NAME[r] == "SHAPE" && $urandom_range(0, 3) != 0) begin
        write_reg(REG_ADDR[r], shape_word($urandom_range(1, 17), $urandom_range(1, 17),
                                          $urandom_range(0, 9), $urandom_range(0, 5)));
      end else if (REG_NAME[r] == "GATES" && $urandom_range(0, 3) != 0) begin
        write_reg(REG_ADDR[r], gates_word($urandom_range(4, 1100), $urandom_range(0, 9)));
      end else begin
        write_reg(REG_ADDR[r], $urandom(), $urandom_range(0, 9) == 0 ? 4'($urandom()) : 4'hF);
      end
    end else if (kind < 55) begin
      read_reg(REG_ADDR[$urandom_range(0, REGS - 1)]);
    end else if (kind < 65) begin
      write_reg(coef_addr($urandom_range(0, 1), $urandom_range(0, 255)), $urandom());
    end else if (kind < 70) begin
      read_reg(coef_addr($urandom_range(0, 1), $urandom_range(0, 255)));
    end else if (kind < 75) begin
      write_reg(A_CTRL, 32'($urandom_range(0, 1)));
    end else if (kind < 78) begin
      read_reg(12'($urandom()));
    end else begin
      idle($urandom_range(0, 3));
    end
  endtask

  // Drive random events, status, page uses and column reads from falling edges
  bit background = 1'b0;

  always @(negedge clk) begin
    if (background && rst_n) begin
      kdb_cf_events_t value;
      kdb_cf_page_evt_t ingest_value;
      kdb_cf_page_evt_t clutter_value;
      bit page;
      value = $urandom_range(0, 3) == 0 ? kdb_cf_events_t'($urandom()) : '0;
      value.no_start = value.no_start && !value.bad_tid;
      events = value;
      if ($urandom_range(0, 15) == 0) begin
        status = kdb_cf_status_t'($urandom());
        if ($urandom_range(0, 1) == 0) status = '0;
      end
      ingest_value  = '0;
      clutter_value = '0;
      page = 1'($urandom());
      if ($urandom_range(0, 11) == 0 && m_use[page] < 3) begin
        ingest_value.claim = 1'b1;
        ingest_value.page  = page;
      end else if ($urandom_range(0, 9) == 0 && m_use[page] > 0) begin
        ingest_value.release_page = 1'b1;
        ingest_value.page = page;
      end
      page = 1'($urandom());
      if ($urandom_range(0, 9) == 0 && m_use[page] > int'(ingest_value.release_page
          && ingest_value.page == page)) begin
        clutter_value.release_page = 1'b1;
        clutter_value.page = page;
      end
      ingest_page  = ingest_value;
      clutter_page = clutter_value;
      coef_req = '0;
      page = 1'($urandom());
      if (m_use[page] > 0 && $urandom_range(0, 1) == 0) begin
        coef_req.valid  = 1'b1;
        coef_req.page   = page;
        coef_req.column = 4'($urandom());
      end
    end
  end

  task automatic test_random();
    begin_test("random");
    write_reg(A_IRQ_MASK, $urandom());
    background = 1'b1;
    for (int i = 0; i < RANDOM_OPS; i++) random_op();
    background = 1'b0;
    @(negedge clk);
    events = '0;
    ingest_page = '0;
    clutter_page = '0;
    coef_req = '0;
    settle();
    read_all();
    end_test();
  endtask

  // Test: reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_traffic();
    begin_test("reset_traffic");
    for (int round = 0; round < 4; round++) begin
      background = 1'b1;
      fork
        begin
          forever random_op();
        end
        begin
          idle($urandom_range(50, 400));
          #($urandom_range(1, 20) * 0.1);
        end
      join_any
      disable fork;
      rst_n = 1'b0;
      background = 1'b0;
      w_apply = 1'b0;
      w_run_flag = 1'b0;
      w_page_flag = 1'b0;
      events = '0;
      ingest_page = '0;
      clutter_page = '0;
      coef_req = '0;
      status = '0;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge clk);
      check(!pready && !irq, "pready or irq high in reset");
      idle(2);
      @(posedge clk);
      #0.1 rst_n = 1'b1;
      @(negedge clk);
      if (round % 2 == 0) begin
        read_reg(A_SHAPE);
        check(last_rdata == 32'h0101_0208, $sformatf("SHAPE reads %08x after reset", last_rdata));
      end else begin
        write_reg(A_SHAPE, shape_word(4, 3, 2, 1));
        read_reg(A_SHAPE);
      end
      read_all();
      read_reg(coef_addr(round % 2, 17));
      check(last_rdata == 0, "coefficient not cleared by reset");
    end
    end_test();
  endtask

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    void'($urandom(SEED));
    $display("register file test, seed %0d", SEED);
    test_reset_values();
    test_bus_errors();
    test_fields();
    test_run_checks();
    test_settings_lock();
    test_flags_counters();
    test_meeting_events();
    test_saturation();
    test_pages();
    test_page_lock();
    test_random();
    test_reset_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
