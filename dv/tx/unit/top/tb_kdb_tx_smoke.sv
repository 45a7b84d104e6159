// Transmit sequencer top-level smoke test

`timescale 1ns / 1ps

module tb_kdb_tx_smoke;

  localparam int ELEMENTS = 64;
  localparam int POSITION = 1;
  localparam longint WATCHDOG = 40000;

  // Register addresses
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_FLAGS = 12'h014;
  localparam logic [11:0] ADDR_PAGE = 12'h020;
  localparam logic [11:0] ADDR_FRAME_FIRST = 12'h024;
  localparam logic [11:0] ADDR_FRAMES = 12'h028;
  localparam logic [11:0] ADDR_ON_TIME = 12'h02C;
  localparam logic [11:0] ADDR_COMMIT = 12'h030;
  localparam logic [11:0] ADDR_WAVE_LEN = 12'h040;
  localparam logic [11:0] ADDR_EVENTS = 12'h060;
  localparam logic [11:0] ADDR_FRAMES_STARTED = 12'h064;
  localparam logic [11:0] ADDR_SATURATED = 12'h068;
  localparam logic [11:0] ADDR_HALTS = 12'h080;
  localparam logic [11:0] ADDR_DESC = 12'h100;
  localparam logic [11:0] ADDR_ELEM = 12'h400;
  localparam logic [11:0] ADDR_WAVE = 12'h800;

  localparam int FLAG_HV_FAULT = 3;
  localparam int FLAG_STOPPED = 9;
  localparam int FLAG_COUNT = 10;
  localparam int SYNC_START = 2;

  // Event under test, focused, page 0 index 7, played twice in one frame
  localparam int EVENT_INDEX = 7;
  localparam int WAVE_BANK = 1;
  localparam int REPEATS = 1;
  localparam int FIRST_ELEMENT = 64 * POSITION + 3;
  localparam int LAST_ELEMENT = 64 * POSITION + 60;
  localparam int DISABLED = 20;
  localparam int PRI = 2000;
  localparam int TRIGGER_OFFSET = 100;
  localparam longint T_REF = 64'd97926296;
  localparam longint SCALE = 64'd34044675;
  localparam longint FOCUS_X = -64'sd393216;
  localparam longint FOCUS_Z = 64'sd2621440;
  localparam int PITCH = 39322;

  // Waveform: positive 3, negative 3, clamp 2, positive 1, end
  localparam int RUNS = 4;
  localparam int RUN_LEVEL[RUNS] = '{1, 2, 0, 1};
  localparam int RUN_CLOCKS[RUNS] = '{3, 3, 2, 1};
  localparam int LEVEL_END = 3;

  logic                clk;
  logic                rst_n;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [        11:0] paddr;
  logic [        31:0] pwdata;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic [ELEMENTS-1:0] tx_p;
  logic [ELEMENTS-1:0] tx_n;
  logic                tx_active;
  logic                line_trigger;
  logic [         7:0] line_event;
  logic [        11:0] sync_out;
  logic                ready_out;
  logic                halt_out;
  logic                irq;
  logic                hv_fault = 1'b0;

  // Block used alone: master, links tied off
  kdb_tx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .position     (2'(POSITION)),
      .sync_master  (1'b1),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (4'hF),
      .s_apb_pprot  (3'b000),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .tx_p         (tx_p),
      .tx_n         (tx_n),
      .tx_active    (tx_active),
      .line_trigger (line_trigger),
      .line_event   (line_event),
      .sync_out     (sync_out),
      .sync_in      (12'h000),
      .ready_out    (ready_out),
      .ready_in     (1'b1),
      .halt_out     (halt_out),
      .halt_in      (1'b0),
      .hv_fault     (hv_fault),
      .irq          (irq)
  );

  // Clock and cycle count
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("0 passed, 1 failed");
      $fatal(1, "watchdog");
    end
  end

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("  error: %s", what);
    end
  endfunction

  task automatic finish_group(string name);
    if (errors == 0) begin
      passed++;
      $display("pass %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // APB4 accesses, driven and sampled on the falling edge
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    while (!pready) @(negedge clk);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb_access(1'b1, addr, data, rdata, error);
    check(!error, $sformatf("write of 0x%08h to 0x%03h failed", data, addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read of 0x%03h failed", addr));
  endtask

  // Element geometry
  function automatic longint element_x(int i);
    return longint'(i - 32) * PITCH;
  endfunction

  function automatic longint element_z(int i);
    return longint'((i * i * 37) % 5000);
  endfunction

  function automatic bit element_driven(int i);
    int global_index;
    global_index = 64 * POSITION + i;
    return global_index >= FIRST_ELEMENT && global_index <= LAST_ELEMENT && i != DISABLED;
  endfunction

  // Integer square root, floor
  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root;
    longint unsigned bit_value;
    root = 0;
    bit_value = 64'd1 << 62;
    while (bit_value > value) bit_value >>= 2;
    while (bit_value != 0) begin
      if (value >= root + bit_value) begin
        value -= root + bit_value;
        root = (root >> 1) + bit_value;
      end else begin
        root >>= 1;
      end
      bit_value >>= 2;
    end
    return root;
  endfunction

  // Round half up after an arithmetic shift right
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  // Fire delay of the specification's focused arithmetic
  function automatic int fire_delay(int i);
    longint          dx;
    longint          dz;
    longint unsigned square_sum;
    longint unsigned root;
    longint          path;
    longint          tau16;
    longint          delay;
    dx = FOCUS_X - element_x(i);
    dz = FOCUS_Z - element_z(i);
    square_sum = longint'(dx * dx + dz * dz);
    root = isqrt(square_sum * 16);
    path = rnd(longint'(SCALE * root), 20);
    tau16 = 4 * T_REF - path;
    delay = rnd(tau16, 16);
    if (delay < 0) delay = 0;
    if (delay > 65535) delay = 65535;
    return int'(delay);
  endfunction

  // Level of element i in the cycle offset clocks after its delay
  function automatic int expected_level(int offset);
    int start;
    start = 0;
    for (int run = 0; run < RUNS; run++) begin
      if (offset >= start && offset < start + RUN_CLOCKS[run]) return RUN_LEVEL[run];
      start += RUN_CLOCKS[run];
    end
    return 0;
  endfunction

  // Port trace from the RUN write on
  typedef struct {
    logic [ELEMENTS-1:0] p;
    logic [ELEMENTS-1:0] n;
    logic                active;
    logic                trigger;
    logic [7:0]          event_index;
    logic [11:0]         sync;
  } trace_t;

  bit     tracing = 1'b0;
  longint trace_first;
  trace_t trace          [$];
  int     both_high = 0;

  always @(negedge clk) begin
    if (rst_n && (tx_p & tx_n) != '0) both_high++;
    if (tracing) trace.push_back('{tx_p, tx_n, tx_active, line_trigger, line_event, sync_out});
  end

  // Stimulus and checks
  int            delays      [ELEMENTS];
  int            wave_length;
  int            largest;
  int            smallest;
  longint        start_words [       $];
  longint        t_start     [       2];
  logic   [31:0] value;
  logic   [31:0] desc        [       8];

  initial begin
    $display("transmit sequencer smoke test");
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    rst_n   = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Load the element table
    $display("loading the element table and waveform %0d", WAVE_BANK);
    apb_read(ADDR_ID, value);
    check(value == 32'h4B445458, $sformatf("ID reads 0x%08h", value));
    for (int i = 0; i < ELEMENTS; i++) begin
      apb_write(ADDR_ELEM + 12'(16 * i), 32'(element_x(i)));
      apb_write(ADDR_ELEM + 12'(16 * i + 4), 32'(element_z(i)));
      apb_write(ADDR_ELEM + 12'(16 * i + 8), 32'(i == DISABLED));
    end

    // Write the waveform
    wave_length = 0;
    for (int run = 0; run < RUNS; run++) begin
      apb_write(ADDR_WAVE + 12'(256 * WAVE_BANK + 4 * run),
                32'((RUN_LEVEL[run] << 10) | (RUN_CLOCKS[run] - 1)));
      wave_length += RUN_CLOCKS[run];
    end
    apb_write(ADDR_WAVE + 12'(256 * WAVE_BANK + 4 * RUNS), 32'(LEVEL_END << 10));
    apb_read(ADDR_WAVE_LEN + 12'(4 * WAVE_BANK), value);
    check(value == 32'(wave_length), $sformatf(
          "WAVE_LEN reads %0d, the runs sum to %0d", value, wave_length));
    finish_group("register access, element table and waveform length");

    // Build and commit the descriptor
    desc[0] = 32'(WAVE_BANK << 2) | (32'd1 << 4) | (32'd1 << 5) | 32'(REPEATS << 8)
        | 32'(FIRST_ELEMENT << 16) | 32'(LAST_ELEMENT << 24);
    desc[1] = 32'(PRI);
    desc[2] = 32'(TRIGGER_OFFSET);
    desc[3] = 32'(T_REF);
    desc[4] = 32'(SCALE);
    desc[5] = 32'(FOCUS_X) & 32'h07FF_FFFF;
    desc[6] = 32'(FOCUS_Z) & 32'h07FF_FFFF;
    desc[7] = 32'd0;
    $display("committing event %0d of page 0", EVENT_INDEX);
    for (int word = 0; word < 8; word++) apb_write(ADDR_DESC + 12'(4 * word), desc[word]);
    apb_write(ADDR_COMMIT, 32'(EVENT_INDEX));
    apb_write(ADDR_PAGE, 32'd0);
    apb_write(ADDR_FRAME_FIRST, 32'(EVENT_INDEX));
    apb_write(ADDR_FRAMES, 32'd1);
    apb_write(ADDR_ON_TIME, 32'd1000);

    // Expected delays
    largest  = 0;
    smallest = 65535;
    for (int i = 0; i < ELEMENTS; i++) begin
      delays[i] = fire_delay(i);
      if (element_driven(i) && delays[i] > largest) largest = delays[i];
      if (element_driven(i) && delays[i] < smallest) smallest = delays[i];
    end
    $display("expected delays %0d to %0d clocks", smallest, largest);

    // Run one frame of two events
    $display("setting RUN");
    trace_first = cycle + 1;
    tracing = 1'b1;
    apb_write(ADDR_CTRL, 32'd1);
    wait (cycle > trace_first + 300 + 2 * PRI + 100);
    tracing = 1'b0;

    // Find the start words, T_k is four cycles after each
    foreach (trace[c]) begin
      if (trace[c].sync[1:0] == 2'(SYNC_START)) start_words.push_back(trace_first + c);
    end
    foreach (start_words[n]) $display("start word at cycle %0d", start_words[n]);
    check(start_words.size() == 2, $sformatf("%0d start words, expected 2", start_words.size()));
    if (start_words.size() >= 2) begin
      t_start[0] = start_words[0] + 4;
      t_start[1] = start_words[1] + 4;
      check(t_start[1] - t_start[0] == PRI, $sformatf(
            "second event %0d cycles after the first, PRI is %0d", t_start[1] - t_start[0], PRI));
      check(t_start[0] - trace_first < 300, "first start more than 300 cycles after RUN");
    end
    finish_group("two start words, the second exactly PRI after the first");

    // Compare every element in every cycle of both events
    if (start_words.size() >= 2) begin
      for (int k = 0; k < 2; k++) begin
        int mismatches;
        mismatches = 0;
        for (longint c = t_start[k] - 8; c < t_start[k] + PRI; c++) begin
          trace_t seen;
          bit     active_expected;
          seen = trace[c-trace_first];
          active_expected = c >= t_start[k] && c < t_start[k] + largest + wave_length;
          check(seen.active == active_expected, $sformatf(
                "event %0d: tx_active %0b at T + %0d", k, seen.active, c - t_start[k]));
          check(seen.trigger == (c == t_start[k] + TRIGGER_OFFSET), $sformatf(
                "event %0d: line_trigger %0b at T + %0d", k, seen.trigger, c - t_start[k]));
          if (seen.trigger) begin
            check(seen.event_index == 8'(EVENT_INDEX), $sformatf(
                  "event %0d: line_event %0d", k, seen.event_index));
          end
          for (int i = 0; i < ELEMENTS; i++) begin
            int level;
            level = 0;
            if (element_driven(i) && c >= t_start[k]) begin
              level = expected_level(int'(c - t_start[k] - delays[i]));
            end
            if (seen.p[i] != (level == 1) || seen.n[i] != (level == 2)) begin
              mismatches++;
              check(1'b0, $sformatf(
                    "event %0d element %0d at T + %0d: p %0b n %0b, expected level %0d (delay %0d)",
                    k,
                    i,
                    c - t_start[k],
                    seen.p[i],
                    seen.n[i],
                    level,
                    delays[i]
                    ));
            end
          end
        end
        $display("event %0d at cycle %0d: %0d element-cycle mismatches", k, t_start[k], mismatches);
      end
    end
    finish_group("every element fires its waveform at the computed delay, tx_active and trigger");

    check(both_high == 0, $sformatf("tx_p and tx_n both high in %0d element-cycles", both_high));
    finish_group("tx_p and tx_n never both high");

    // Check the run ended cleanly
    apb_read(ADDR_STATUS, value);
    check(value[0] == 1'b0, "STATUS.running still set after the frame");
    apb_read(ADDR_FLAGS, value);
    check(value == 32'(1 << FLAG_STOPPED), $sformatf("FLAGS 0x%03h, expected stopped only", value));
    apb_read(ADDR_EVENTS, value);
    check(value == 32'd2, $sformatf("EVENTS %0d, expected 2", value));
    apb_read(ADDR_FRAMES_STARTED, value);
    check(value == 32'd1, $sformatf("FRAMES_STARTED %0d, expected 1", value));
    apb_read(ADDR_SATURATED, value);
    check(value == 32'd0, $sformatf("SATURATED %0d, expected 0", value));
    for (int cause = 0; cause < 7; cause++) begin
      apb_read(ADDR_HALTS + 12'(4 * cause), value);
      check(value == 32'd0, $sformatf("HALTS[%0d] %0d", cause, value));
    end
    apb_read(ADDR_CTRL, value);
    check(value[0] == 1'b0, "CTRL.run still set after the stop");
    check(!halt_out && !irq && !tx_active, "halt_out, irq or tx_active high after the stop");
    finish_group("run stops after one frame with counters and flags as expected");

    // Cut the next run with a 500 ps hv_fault pulse between two edges
    $display("hv_fault pulse of 500 ps during an event");
    apb_write(ADDR_FLAGS, 32'((1 << FLAG_COUNT) - 1));
    apb_write(ADDR_CTRL, 32'd1);
    wait (tx_active);
    @(posedge clk);
    #0.5 hv_fault = 1'b1;
    #0.01;
    check(tx_p == '0 && tx_n == '0 && !tx_active, "outputs not cleared at once by hv_fault");
    #0.49 hv_fault = 1'b0;
    for (int edge_number = 1; edge_number <= 3; edge_number++) begin
      @(posedge clk);
      #0.2;
      check(halt_out == (edge_number == 3), $sformatf(
            "halt_out %0b after rising edge %0d of the pulse, expected high from edge 3",
            halt_out, edge_number));
    end
    begin
      int driven_cycles;
      driven_cycles = 0;
      repeat (2 * PRI) begin
        @(negedge clk);
        if (tx_p != '0 || tx_n != '0 || tx_active) driven_cycles++;
      end
      check(driven_cycles == 0, $sformatf("%0d cycles driven after the pulse", driven_cycles));
    end
    apb_read(ADDR_FLAGS, value);
    check(value == 32'(1 << FLAG_HV_FAULT), $sformatf("FLAGS 0x%03h, expected hv_fault only", value));
    apb_read(ADDR_HALTS + 12'(4 * FLAG_HV_FAULT), value);
    check(value == 32'd1, $sformatf("HALTS[hv_fault] %0d, expected 1", value));
    apb_read(ADDR_CTRL, value);
    check(value[0] == 1'b0, "CTRL.run still set after the hv_fault halt");
    check(halt_out, "halt_out low after the hv_fault halt");
    finish_group("short hv_fault pulse halts the instance with the clamp held");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("smoke test failed");
    $finish;
  end

endmodule
