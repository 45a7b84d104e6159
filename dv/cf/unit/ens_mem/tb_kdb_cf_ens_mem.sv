// Color-flow ensemble memory unit testbench

module tb_kdb_cf_ens_mem;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int CYCLES = 60_000;

  localparam kdb_cf_cfg_t CFG = KDB_CF_CFG;
  localparam int MACROS = CFG.capacity / CFG.macro_words;
  localparam int WORD_W = $clog2(CFG.macro_words);
  localparam int WATCHDOG = 200_000;

  typedef struct {
    int          due;
    logic [31:0] data;
  } read_t;

  logic           clk;
  logic           rst_n;
  kdb_cf_wr_req_t wr;
  kdb_cf_rd_req_t rd;
  kdb_cf_rd_rsp_t rsp;

  kdb_cf_ens_mem #(
      .CFG(CFG)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .wr_i (wr),
      .rd_i (rd),
      .rd_o (rsp)
  );

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int errors = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog: no end after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Watch every macro enable
  logic [BUFFERS-1:0][MACROS-1:0] enable;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      assign enable[buffer][macro] = dut.g_buffer[buffer].g_macro[macro].u_ram.ce;
    end
  end

  // Shadow memory and the reads in flight
  logic  [31:0] shadow            [BUFFERS] [CFG.capacity];
  bit           known             [BUFFERS] [CFG.capacity];
  read_t        pending           [      $];
  int           reads_checked = 0;
  int           enable_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [BUFFERS-1:0][MACROS-1:0] want;
      want = '0;
      if (wr.we) want[wr.buffer][wr.addr[WORD_W+:$clog2(MACROS)]] = 1'b1;
      if (rd.re) want[rd.buffer][rd.addr[WORD_W+:$clog2(MACROS)]] = 1'b1;
      if (enable != want) begin
        enable_errors++;
        error($sformatf("macro enables %b, expected %b", enable, want));
      end
      if (rsp.valid) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          error("read data without a request two cycles before");
        end else begin
          read_t head;
          head = pending.pop_front();
          if (rsp.data !== head.data)
            error($sformatf("read %08h, expected %08h", rsp.data, head.data));
          reads_checked++;
        end
      end else if (pending.size() > 0 && pending[0].due == cycle) begin
        error("no read data two cycles after the request");
        void'(pending.pop_front());
      end
      if (rd.re) begin
        if (known[rd.buffer][rd.addr])
          pending.push_back('{cycle + MEM_READ_LATENCY, shadow[rd.buffer][rd.addr]});
        else pending.push_back('{cycle + MEM_READ_LATENCY, 'x});
      end
      if (wr.we) begin
        shadow[wr.buffer][wr.addr] = wr.data;
        known[wr.buffer][wr.addr]  = 1'b1;
      end
    end
  end

  task automatic report(string name, int first_errors, bit condition, string detail);
    if (errors == first_errors && condition) begin
      passed++;
      $display("pass %s%s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s%s (%0d errors)", name, detail, errors - first_errors);
    end
  endtask

  logic written_buffer;

  // Write one buffer while the other is read, with idle cycles
  task automatic traffic(int cycles, int write_rate, int read_rate, bit sequential);
    int   address = 0;
    logic written;
    repeat (cycles) begin
      @(negedge clk);
      wr = '0;
      rd = '0;
      written = $urandom_range(99) < write_rate;
      if (written) begin
        wr.we     = 1'b1;
        wr.buffer = written_buffer;
        wr.addr   = sequential ? ADDR_W'(address) : ADDR_W'($urandom_range(CFG.capacity - 1));
        wr.data   = $urandom();
        address   = (address + 1) % CFG.capacity;
      end
      if ($urandom_range(99) < read_rate) begin
        rd.re     = 1'b1;
        rd.buffer = !written_buffer;
        rd.addr   = ADDR_W'($urandom_range(CFG.capacity - 1));
      end
    end
    @(negedge clk);
    wr = '0;
    rd = '0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    int first;
    void'($urandom(SEED));
    wr = '0;
    rd = '0;
    rst_n = 1'b0;
    written_buffer = 1'b0;
    repeat (3) @(negedge clk);
    first = errors;
    if (rsp.valid !== 1'b0) error("read valid high in reset");
    rst_n = 1'b1;
    @(negedge clk);
    report("reset", first, 1, ": read valid low");

    // Fill both buffers end to end, then read them back while writing the other
    for (int pass = 0; pass < 2; pass++) begin
      first = errors;
      written_buffer = pass[0];
      traffic(CFG.capacity + 8, 100, 0, 1);
      report($sformatf("fill buffer %0d", pass), first, 1, ": every word written once");
    end

    // Random traffic, buffers swapped now and then
    first = errors;
    for (int block = 0; block < 8; block++) begin
      written_buffer = block[0];
      traffic(CYCLES / 8, 70, 80, 0);
    end
    report("random writes and reads", first, reads_checked > CYCLES / 2, $sformatf(
           ": %0d reads checked", reads_checked));

    // Back-to-back reads of every macro in turn
    first = errors;
    for (int step = 0; step < 4 * MACROS; step++) begin
      @(negedge clk);
      wr        = '0;
      rd.re     = 1'b1;
      rd.buffer = step[0];
      rd.addr   = ADDR_W'((step % MACROS) * CFG.macro_words + $urandom_range(CFG.macro_words - 1));
    end
    @(negedge clk);
    rd = '0;
    repeat (4) @(negedge clk);
    report("macro walk", first, enable_errors == 0, "");

    // Reset in mid-traffic, then read the kept contents
    first = errors;
    fork
      traffic(2000, 50, 80, 0);
      begin
        repeat (700) @(negedge clk);
        rst_n = 1'b0;
        pending.delete();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    traffic(2000, 50, 80, 0);
    report("reset in mid-traffic", first, 1, "");

    $display("tb_kdb_cf_ens_mem: seed %0d, %0d cycles, %0d reads checked", SEED, cycle,
             reads_checked);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
