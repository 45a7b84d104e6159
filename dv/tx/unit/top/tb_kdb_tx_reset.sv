// Transmit sequencer reset and fault between clock edges, two instances

`timescale 1ns / 1ps

module tb_kdb_tx_reset;

  localparam int INSTANCES = 2;
  localparam int ELEMENTS = 64;
  localparam int MASTER = 0;
  localparam int SLAVE = 1;
  localparam realtime PERIOD = 2.5;
  localparam longint WATCHDOG = 60000;

  // Register addresses and fields
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_FLAGS = 12'h014;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h018;
  localparam logic [11:0] ADDR_PAGE = 12'h020;
  localparam logic [11:0] ADDR_FRAME_FIRST = 12'h024;
  localparam logic [11:0] ADDR_FRAMES = 12'h028;
  localparam logic [11:0] ADDR_COMMIT = 12'h030;
  localparam logic [11:0] ADDR_DESC = 12'h100;
  localparam logic [11:0] ADDR_WAVE = 12'h800;

  localparam int FLAG_HV_FAULT = 3;
  localparam int FLAG_HALT_IN = 4;
  localparam int FLAG_COUNT = 10;
  localparam int STATUS_TX_ACTIVE = 5;
  localparam int SYNC_START = 2;

  // Plane-wave event with every delay at 10 clocks and one positive run of
  // 1,024 clocks, so tx_active stays high from one event into the next
  localparam int EVENT_INDEX = 3;
  localparam int DELAY = 10;
  localparam int WAVE_CLOCKS = 1024;
  localparam int PRI = DELAY + WAVE_CLOCKS;
  localparam int TRIGGER_OFFSET = 40;
  localparam int LEVEL_POS = 1;
  localparam int LEVEL_END = 3;

  logic                                   clk = 1'b0;
  logic [INSTANCES-1:0]                   rst_n = '0;
  logic [INSTANCES-1:0]                   hv_fault = '0;
  logic [INSTANCES-1:0]                   psel = '0;
  logic [INSTANCES-1:0]                   penable = '0;
  logic [INSTANCES-1:0]                   pwrite = '0;
  logic [INSTANCES-1:0][            11:0] paddr = '0;
  logic [INSTANCES-1:0][            31:0] pwdata = '0;
  logic [INSTANCES-1:0][            31:0] prdata;
  logic [INSTANCES-1:0]                   pready;
  logic [INSTANCES-1:0]                   pslverr;
  logic [INSTANCES-1:0][    ELEMENTS-1:0] tx_p;
  logic [INSTANCES-1:0][    ELEMENTS-1:0] tx_n;
  logic [INSTANCES-1:0]                   tx_active;
  logic [INSTANCES-1:0]                   line_trigger;
  logic [INSTANCES-1:0][             7:0] line_event;
  logic [INSTANCES-1:0][            11:0] sync_out;
  logic [INSTANCES-1:0]                   ready_out;
  logic [INSTANCES-1:0]                   halt_out;
  logic [INSTANCES-1:0]                   irq;

  // Clock, rising edges numbered and timed
  longint  edge_count = 0;
  realtime last_rise = 0.0;

  initial begin
    forever begin
      #(PERIOD / 2);
      clk = 1'b1;
      last_rise = $realtime;
      edge_count++;
      #(PERIOD / 2);
      clk = 1'b0;
    end
  end

  initial begin
    wait (edge_count > WATCHDOG);
    $display("FAIL watchdog at edge %0d", edge_count);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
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

  // Changes between rising edges, counted per instance
  int output_changes[INSTANCES];
  int inside_changes[INSTANCES];
  int pulser_changes[INSTANCES];

  function automatic bit between_edges();
    return $realtime != last_rise;
  endfunction

  // Two instances, the master at position 0
  for (genvar index = 0; index < INSTANCES; index++) begin : g_tx
    kdb_tx u_tx (
        .clk          (clk),
        .rst_n        (rst_n[index]),
        .position     (2'(index)),
        .sync_master  (index == MASTER),
        .s_apb_psel   (psel[index]),
        .s_apb_penable(penable[index]),
        .s_apb_pwrite (pwrite[index]),
        .s_apb_paddr  (paddr[index]),
        .s_apb_pwdata (pwdata[index]),
        .s_apb_pstrb  (4'hF),
        .s_apb_pprot  (3'b000),
        .s_apb_prdata (prdata[index]),
        .s_apb_pready (pready[index]),
        .s_apb_pslverr(pslverr[index]),
        .tx_p         (tx_p[index]),
        .tx_n         (tx_n[index]),
        .tx_active    (tx_active[index]),
        .line_trigger (line_trigger[index]),
        .line_event   (line_event[index]),
        .sync_out     (sync_out[index]),
        .sync_in      (index == MASTER ? 12'h000 : sync_out[MASTER]),
        .ready_out    (ready_out[index]),
        .ready_in     (index == MASTER ? ready_out[SLAVE] : 1'b1),
        .halt_out     (halt_out[index]),
        .halt_in      (halt_out[INSTANCES-1-index]),
        .hv_fault     (hv_fault[index]),
        .irq          (irq[index])
    );

    // Report a change between edges of a port that others sample
    task automatic output_change(string name);
      if (between_edges()) begin
        output_changes[index]++;
        if (output_changes[index] <= 5) begin
          $display("  instance %0d: %s changed at %0.3f ns, between rising edges", index, name,
                   $realtime);
        end
      end
    endtask

    always @(line_trigger[index]) output_change("line_trigger");
    always @(line_event[index]) output_change("line_event");
    always @(sync_out[index]) output_change("sync_out");
    always @(ready_out[index]) output_change("ready_out");
    always @(halt_out[index]) output_change("halt_out");
    always @(irq[index]) output_change("irq");
    always @(pready[index]) output_change("s_apb_pready");
    always @(prdata[index]) output_change("s_apb_prdata");
    always @(pslverr[index]) output_change("s_apb_pslverr");

    // Report a change between edges of what the synchronous logic samples
    task automatic inside_change(string name);
      if (between_edges()) begin
        inside_changes[index]++;
        if (inside_changes[index] <= 5) begin
          $display("  instance %0d: %s changed at %0.3f ns, between rising edges", index, name,
                   $realtime);
        end
      end
    endtask

    always @(u_tx.fault) inside_change("fault");
    always @(u_tx.u_regs.tx_active_i) inside_change("tx_active seen by the register file");
    always @(u_tx.fire_status) inside_change("fire unit status");
    always @(u_tx.position_q) inside_change("position strap flops");
    always @(u_tx.sync_master_q) inside_change("sync_master strap flop");

    // Pulser outputs may change between edges only to clear, under reset or a fault
    always @(tx_p[index] or tx_n[index] or tx_active[index]) begin
      if (between_edges()) begin
        if (tx_p[index] != '0 || tx_n[index] != '0 || tx_active[index]
            || (rst_n[index] && !hv_fault[index])) begin
          pulser_changes[index]++;
          if (pulser_changes[index] <= 5) begin
            $display("  instance %0d: pulser output changed at %0.3f ns outside a clear", index,
                     $realtime);
          end
        end
      end
    end
  end

  // APB4 accesses, driven and sampled on the falling edge
  task automatic apb_access(input int unit, input bit write, input logic [11:0] addr,
                            input logic [31:0] data, output logic [31:0] rdata,
                            output bit error);
    @(negedge clk);
    psel[unit]    = 1'b1;
    penable[unit] = 1'b0;
    pwrite[unit]  = write;
    paddr[unit]   = addr;
    pwdata[unit]  = data;
    @(negedge clk);
    penable[unit] = 1'b1;
    @(negedge clk);
    while (!pready[unit]) @(negedge clk);
    rdata = prdata[unit];
    error = pslverr[unit];
    @(negedge clk);
    psel[unit]    = 1'b0;
    penable[unit] = 1'b0;
  endtask

  task automatic apb_write(input int unit, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          error;
    apb_access(unit, 1'b1, addr, data, rdata, error);
    check(!error, $sformatf("instance %0d: write of 0x%08h to 0x%03h failed", unit, data, addr));
  endtask

  task automatic apb_read(input int unit, input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_access(unit, 1'b0, addr, '0, data, error);
    check(!error, $sformatf("instance %0d: read of 0x%03h failed", unit, addr));
  endtask

  // Load what a reset clears, and on the first call the descriptor
  task automatic load(input int unit, input bit with_descriptor);
    logic [31:0] desc[8];
    apb_write(unit, ADDR_WAVE, 32'((LEVEL_POS << 10) | (WAVE_CLOCKS - 1)));
    apb_write(unit, ADDR_WAVE + 12'd4, 32'(LEVEL_END << 10));
    if (with_descriptor) begin
      desc[0] = 32'd1 | (32'd1 << 4) | (32'd1 << 5) | (32'd0 << 16) | (32'd127 << 24);
      desc[1] = 32'(PRI);
      desc[2] = 32'(TRIGGER_OFFSET);
      desc[3] = 32'(DELAY << 14);
      for (int word = 4; word < 8; word++) desc[word] = 32'd0;
      for (int word = 0; word < 8; word++) apb_write(unit, ADDR_DESC + 12'(4 * word), desc[word]);
      apb_write(unit, ADDR_COMMIT, 32'(EVENT_INDEX));
    end
    apb_write(unit, ADDR_PAGE, 32'd0);
    apb_write(unit, ADDR_FRAME_FIRST, 32'(EVENT_INDEX));
    apb_write(unit, ADDR_FRAMES, 32'd0);
    apb_write(unit, ADDR_IRQ_MASK, 32'((1 << FLAG_HV_FAULT) | (1 << FLAG_HALT_IN)));
  endtask

  // Start a run on both, the slave first, and wait for the second start word
  task automatic start_run();
    int words;
    for (int unit = 0; unit < INSTANCES; unit++) apb_write(unit, ADDR_FLAGS, 32'((1 << FLAG_COUNT) - 1));
    apb_write(SLAVE, ADDR_CTRL, 32'd1);
    apb_write(MASTER, ADDR_CTRL, 32'd1);
    words = 0;
    while (words < 2) begin
      @(posedge clk);
      #0.2;
      if (sync_out[MASTER][1:0] == 2'(SYNC_START)) words++;
    end
  endtask

  // Release one instance from reset
  task automatic release_reset(input int unit);
    @(posedge clk);
    #0.3 rst_n[unit] = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Watch the edges after a reset or fault
  // Returns, counted from edge base, the first edge after which halt_out of
  // each instance is high and the first after which the pulser outputs and
  // tx_active of each instance are low.
  task automatic watch_edges(input longint base, output int halt_edge[INSTANCES],
                             output int clamp_edge[INSTANCES]);
    for (int unit = 0; unit < INSTANCES; unit++) begin
      halt_edge[unit]  = halt_out[unit] ? 0 : -1;
      clamp_edge[unit] = (tx_active[unit] || tx_p[unit] != '0) ? -1 : 0;
    end
    repeat (8) begin
      @(posedge clk);
      #0.2;
      for (int unit = 0; unit < INSTANCES; unit++) begin
        if (halt_out[unit] && halt_edge[unit] < 0) halt_edge[unit] = int'(edge_count - base);
        if (!tx_active[unit] && tx_p[unit] == '0 && clamp_edge[unit] < 0) begin
          clamp_edge[unit] = int'(edge_count - base);
        end
      end
    end
  endtask

  // Assert rst_n of one instance halfway between two edges while both play
  // Called 0.2 ns after an edge. Edge a is the first that samples rst_n low.
  // The reset instance clears its pulser outputs at once and raises halt_out
  // at a + 1, and the other halts through halt_in and clamps from a + 3.
  task automatic reset_while_playing(input int unit, input string name);
    int     other;
    int     halt_edge [INSTANCES];
    int     clamp_edge[INSTANCES];
    longint edge_a;
    bit     driving;
    bit     cleared;
    other = INSTANCES - 1 - unit;
    driving = tx_active[unit] && tx_p[unit] != '0 && tx_active[other];
    #(PERIOD / 2 - 0.2);
    rst_n[unit] = 1'b0;
    edge_a = edge_count + 1;
    #0.01;
    cleared = !tx_active[unit] && tx_p[unit] == '0 && tx_n[unit] == '0;
    watch_edges(edge_a, halt_edge, clamp_edge);
    $display("%s: halt_out at a + %0d, the other's halt_out at a + %0d, the other clamps at a + %0d",
             name, halt_edge[unit], halt_edge[other], clamp_edge[other]);
    check(driving, "both instances were not driving when rst_n fell");
    check(cleared, "pulser outputs or tx_active not cleared at once by rst_n");
    check(halt_edge[unit] == 1, $sformatf("halt_out rose at a + %0d, expected a + 1", halt_edge[unit]));
    check(clamp_edge[other] == 3, $sformatf(
          "the other instance clamped at a + %0d, expected a + 3", clamp_edge[other]));
    check(halt_edge[other] == 3, $sformatf(
          "the other instance's halt_out rose at a + %0d, expected a + 3", halt_edge[other]));
  endtask

  logic [31:0] value;

  initial begin
    $display("transmit sequencer reset between clock edges, %0d instances", INSTANCES);
    for (int unit = 0; unit < INSTANCES; unit++) begin
      output_changes[unit] = 0;
      inside_changes[unit] = 0;
      pulser_changes[unit] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = '1;
    repeat (4) @(negedge clk);
    load(SLAVE, 1'b1);
    load(MASTER, 1'b1);
    start_run();
    apb_read(MASTER, ADDR_STATUS, value);
    check(value[STATUS_TX_ACTIVE] == 1'b1, "STATUS.tx_active reads 0 while the event plays");
    finish_group("two instances play the event");

    // Reset the slave while both play
    $display("reset of the slave between two edges");
    repeat (100) @(posedge clk);
    #0.2;
    reset_while_playing(SLAVE, "slave reset");
    finish_group("slave reset: clear at once, halt_out at a + 1, master clamps at a + 3");
    release_reset(SLAVE);
    load(SLAVE, 1'b0);
    start_run();

    // Reset the master in the cycle of a start word
    $display("reset of the master in the cycle of its start word");
    do begin
      @(posedge clk);
      #0.2;
    end while (sync_out[MASTER][1:0] != 2'(SYNC_START));
    reset_while_playing(MASTER, "master reset");
    finish_group("master reset: clear at once, halt_out at a + 1, slave clamps at a + 3");
    release_reset(MASTER);
    load(MASTER, 1'b0);
    start_run();

    // Fault on the slave, then reset it while its level is high
    // With e_n the n-th edge after hv_fault rises, the level rises at e_2,
    // the slave halts in that cycle and raises halt_out at e_3, and the halt
    // clamps the copy of tx_active from e_5 while the port falls at once.
    // The master clamps 2 cycles after halt_out rises.
    $display("hv_fault on the slave, then a reset in its fault level");
    begin
      int     halt_edge [INSTANCES];
      int     clamp_edge[INSTANCES];
      int     level_edge;
      int     copy_edge;
      int     fall_edge;
      int     irq_edge;
      longint edge_0;
      longint edge_a;
      bit     cleared;
      bit     driving;
      repeat (100) @(posedge clk);
      edge_0 = edge_count;
      driving = tx_active[SLAVE] && tx_active[MASTER];
      #0.5 hv_fault[SLAVE] = 1'b1;
      #0.01 cleared = !tx_active[SLAVE] && tx_p[SLAVE] == '0 && tx_n[SLAVE] == '0;
      level_edge = -1;
      copy_edge  = -1;
      for (int unit = 0; unit < INSTANCES; unit++) begin
        halt_edge[unit]  = -1;
        clamp_edge[unit] = -1;
      end
      repeat (6) begin
        @(posedge clk);
        #0.2;
        if (g_tx[SLAVE].u_tx.fault && level_edge < 0) level_edge = int'(edge_count - edge_0);
        if (!g_tx[SLAVE].u_tx.u_regs.tx_active_i && copy_edge < 0) copy_edge = int'(edge_count - edge_0);
        for (int unit = 0; unit < INSTANCES; unit++) begin
          if (halt_out[unit] && halt_edge[unit] < 0) halt_edge[unit] = int'(edge_count - edge_0);
          if (!tx_active[unit] && tx_p[unit] == '0 && clamp_edge[unit] < 0) begin
            clamp_edge[unit] = int'(edge_count - edge_0);
          end
        end
      end
      $display("slave fault: level at e_%0d, halt_out at e_%0d, STATUS.tx_active low at e_%0d, master clamps at e_%0d",
               level_edge, halt_edge[SLAVE], copy_edge, clamp_edge[MASTER]);
      check(driving, "both instances were not driving when hv_fault rose");
      check(cleared, "pulser outputs or tx_active not cleared at once by hv_fault");
      check(level_edge == 2, $sformatf("fault level rose at e_%0d, expected e_2", level_edge));
      check(halt_edge[SLAVE] == 3, $sformatf("halt_out rose at e_%0d, expected e_3", halt_edge[SLAVE]));
      check(copy_edge == 5, $sformatf("tx_active copy fell at e_%0d, expected e_5", copy_edge));
      check(clamp_edge[MASTER] == 5, $sformatf("master clamped at e_%0d, expected e_5", clamp_edge[MASTER]));
      check(irq[SLAVE], "irq of the slave low with its hv_fault flag set");
      finish_group("slave fault: clear at once, STATUS.tx_active low from e_5, master clamps at e_5");

      // Reset the slave halfway through a cycle of its level
      #(PERIOD / 2 - 0.2);
      rst_n[SLAVE] = 1'b0;
      edge_a = edge_count + 1;
      fall_edge = -1;
      irq_edge = -1;
      repeat (3) begin
        @(posedge clk);
        #0.2;
        if (!g_tx[SLAVE].u_tx.fault && fall_edge < 0) fall_edge = int'(edge_count - edge_a);
        if (!irq[SLAVE] && irq_edge < 0) irq_edge = int'(edge_count - edge_a);
      end
      hv_fault[SLAVE] = 1'b0;
      $display("slave reset in its fault level: level low at a + %0d, irq low at a + %0d", fall_edge,
               irq_edge);
      check(fall_edge == 1, $sformatf("fault level fell at a + %0d, expected a + 1", fall_edge));
      check(irq_edge == 1, $sformatf("irq fell at a + %0d, expected a + 1", irq_edge));
      release_reset(SLAVE);
      repeat (8) @(posedge clk);
      check(!g_tx[SLAVE].u_tx.fault, "fault level high after the reset");
      finish_group("slave reset in its fault level: level and irq fall at a + 1");
    end

    // Changes between edges over the whole run
    for (int unit = 0; unit < INSTANCES; unit++) begin
      $display("instance %0d: %0d output, %0d internal and %0d pulser changes between edges", unit,
               output_changes[unit], inside_changes[unit], pulser_changes[unit]);
      check(output_changes[unit] == 0, $sformatf(
            "instance %0d: %0d changes of sampled outputs between edges", unit, output_changes[unit]));
      check(pulser_changes[unit] == 0, $sformatf(
            "instance %0d: %0d pulser changes between edges outside a clear", unit,
            pulser_changes[unit]));
    end
    finish_group("line_trigger, line_event, sync_out, ready_out, halt_out, irq and APB change only at edges");
    for (int unit = 0; unit < INSTANCES; unit++) begin
      check(inside_changes[unit] == 0, $sformatf(
            "instance %0d: %0d internal changes between edges", unit, inside_changes[unit]));
    end
    finish_group("fault, the tx_active seen inside, fire status and straps change only at edges");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("reset test failed");
    $finish;
  end

endmodule
