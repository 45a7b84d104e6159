// Fault synchronizer unit testbench

`timescale 1ns / 1ps

module tb_kdb_tx_fault_sync;

  localparam realtime PERIOD = 2.5;
  localparam int QUIET = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_sync_n;
  logic hv_fault = 1'b0;
  logic clear_n;
  logic fault;

  int   edge_count = 0;
  int   passed = 0;
  int   failed = 0;

  // Block reset as the top level makes it
  kdb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  kdb_tx_fault_sync dut (.*);

  // Run the clock and number its rising edges
  realtime last_rise = 0.0;

  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    last_rise = $realtime;
    edge_count <= edge_count + 1;
  end

  // Count changes of the level between rising edges
  int between_edges = 0;

  always @(fault) begin
    if ($realtime != last_rise) begin
      between_edges++;
      $display("level changed to %b at %0.3f ns, between rising edges", fault, $realtime);
    end
  end

  // Record the outputs just after each edge
  int fault_rise;
  int fault_fall;
  int clear_rise;
  bit clear_seen_low;
  int level_edges[$];
  logic level_last = 1'b0;

  always @(posedge clk) begin
    #0.2;
    if (fault && fault_rise < 0) fault_rise = edge_count;
    if (!fault && fault_rise >= 0 && fault_fall < 0) fault_fall = edge_count;
    if (clear_n && clear_seen_low && clear_rise < 0) clear_rise = edge_count;
    if (fault !== level_last) level_edges.push_back(edge_count);
    level_last = fault;
  end

  function automatic void check(string name, int got, int expected);
    if (got == expected) begin
      passed++;
      $display("pass %s: %0d", name, got);
    end else begin
      failed++;
      $display("FAIL %s: got %0d, expected %0d", name, got, expected);
    end
  endfunction

  // Clear the records of the last case
  task automatic clear_records();
    fault_rise = -1;
    fault_fall = -1;
    clear_rise = -1;
    clear_seen_low = 1'b0;
    level_edges.delete();
  endtask

  // Edge of the n-th change of the level, counted from a given edge
  function automatic int level_edge(int n, int edge_before);
    if (n >= level_edges.size()) return -1;
    return level_edges[n] - edge_before;
  endfunction

  // Wait a set time after an edge, whose number is returned
  task automatic after_edge(input realtime offset, output int edge_number);
    @(posedge clk);
    #offset;
    edge_number = edge_count;
  endtask

  // Play one pulse and compare with the cycles of the specification
  // With e_n the n-th rising edge after hv_fault rises and f the first edge
  // at which hv_fault is low again, the level rises at e_2, falls at
  // max(f + 2, e_5), and the clear is released two edges after the fall.
  task automatic pulse_case(input string name, input realtime offset, input realtime width);
    int edge_before;
    int first_low;
    int expected_fall;

    clear_records();
    after_edge(offset, edge_before);
    hv_fault = 1'b1;
    #0.01;
    check({name, ": clear low at once"}, int'(clear_n), 0);
    clear_seen_low = 1'b1;
    #(width - 0.01);
    hv_fault = 1'b0;
    first_low = edge_before + 1;
    while (realtime'(first_low - edge_before) * PERIOD < offset + width) first_low++;
    expected_fall = (first_low - edge_before + 2 > 5) ? first_low + 2 : edge_before + 5;
    repeat (expected_fall - edge_before + QUIET) @(posedge clk);
    $display("%s: pulse of %0.2f ns, %0.2f ns after edge %0d, hv_fault low at edge %0d", name,
             width, offset, edge_before, first_low);
    check({name, ": level rises at e_2"}, fault_rise - edge_before, 2);
    check({name, ": level falls at max(f + 2, e_5)"}, fault_fall - edge_before,
          expected_fall - edge_before);
    check({name, ": clear released two edges after the fall"}, clear_rise - fault_fall, 2);
  endtask

  initial begin
    $display("fault synchronizer: reset");
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.2;
    check("clear high after reset", int'(clear_n), 1);
    check("level low after reset", int'(fault), 0);

    pulse_case("500 ps between edges", 0.5, 0.5);
    pulse_case("100 ps between edges", 1.7, 0.1);
    pulse_case("1 ns across one edge", 2.0, 1.0);
    pulse_case("two cycles", 0.4, 5.0);
    pulse_case("ten cycles", 1.1, 25.0);

    // Second short pulse while the level of the first is still high
    // The first pulse clears the catch flop at its e_3. The second rises just
    // after, so the catch flop clears again at the next edge, the first
    // level flop holds 1 one cycle longer and the level falls one edge later.
    begin
      int edge_before;
      clear_records();
      $display("second pulse while the level is high");
      after_edge(0.5, edge_before);
      hv_fault = 1'b1;
      clear_seen_low = 1'b1;
      #0.5 hv_fault = 1'b0;
      repeat (3) @(posedge clk);
      #0.5 hv_fault = 1'b1;
      #0.5 hv_fault = 1'b0;
      repeat (QUIET) @(posedge clk);
      check("two pulses: level rises at e_2 of the first", fault_rise - edge_before, 2);
      check("two pulses: level falls at e_6 of the first", fault_fall - edge_before, 6);
      check("two pulses: clear released two edges after the fall", clear_rise - fault_fall, 2);
    end

    // Second pulse in the last cycle of the level
    // The first pulse is high at e_1 and e_2 and low at e_3, so its level
    // rises at e_2 and falls at e_5. The second rises and falls between e_4
    // and e_5 of the first, which are its e_0 and e_1. It clears the catch
    // flop again at e_5 after the first level flop has dropped, so the level
    // falls at its e_1, is high again from its e_2 and falls at its f + 2.
    begin
      int edge_before;
      clear_records();
      $display("second pulse in the last cycle of the level");
      after_edge(0.5, edge_before);
      hv_fault = 1'b1;
      clear_seen_low = 1'b1;
      #5.0 hv_fault = 1'b0;
      repeat (2) @(posedge clk);
      #0.5 hv_fault = 1'b1;
      #0.5 hv_fault = 1'b0;
      repeat (QUIET) @(posedge clk);
      check("last cycle: level changes 4 times", level_edges.size(), 4);
      check("last cycle: level rises at e_2 of the first", level_edge(0, edge_before), 2);
      check("last cycle: level falls at e_1 of the second", level_edge(1, edge_before), 5);
      check("last cycle: level high again at e_2 of the second", level_edge(2, edge_before), 6);
      check("last cycle: level falls at f + 2 of the second", level_edge(3, edge_before), 7);
      check("last cycle: clear released two edges after the last fall",
            clear_rise - edge_before, 9);
    end

    // Pulse in reset leaves nothing behind
    // The block reset is low from the second edge that samples rst_n low up
    // to the second edge that samples it high, and the pulse lies inside.
    begin
      int edge_before;
      clear_records();
      $display("pulse while the block is in reset");
      after_edge(1.25, edge_before);
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #0.5 hv_fault = 1'b1;
      #0.5 hv_fault = 1'b0;
      @(posedge clk);
      #1.25 rst_n = 1'b1;
      repeat (QUIET) @(posedge clk);
      check("pulse in reset: level stays low", fault_rise, -1);
      check("pulse in reset: clear released", int'(clear_n), 1);
    end

    // Fault held through the end of reset
    // rst_n rises just after edge r - 1, and the block leaves reset at r + 1.
    // The fault counts as a pulse that rises in the first cycle after reset,
    // whose e_1 is r + 2, so the level rises at r + 3. hv_fault is low from
    // f = r + 6, which sets the fall at f + 2.
    begin
      int edge_before;
      int release_edge;
      clear_records();
      $display("hv_fault high as the block leaves reset");
      after_edge(1.25, edge_before);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #0.5 hv_fault = 1'b1;
      clear_seen_low = 1'b1;
      @(posedge clk);
      #0.5 rst_n = 1'b1;
      release_edge = edge_count + 1;
      repeat (6) @(posedge clk);
      #0.5 hv_fault = 1'b0;
      repeat (QUIET) @(posedge clk);
      check("fault at reset end: level rises at r + 3", level_edge(0, release_edge), 3);
      check("fault at reset end: level falls at f + 2", level_edge(1, release_edge), 8);
      check("fault at reset end: clear released two edges after the fall",
            clear_rise - release_edge, 10);
    end

    // Reset between two edges while the level is high
    // The level holds until the second edge that samples rst_n low, where the
    // block reset clears it. hv_fault ends while the block is in reset.
    begin
      int edge_before;
      int reset_edge;
      int level_held;
      clear_records();
      $display("reset between edges while the level is high");
      after_edge(0.5, edge_before);
      hv_fault = 1'b1;
      repeat (4) @(posedge clk);
      #1.25 rst_n = 1'b0;
      #0.01 level_held = fault;
      reset_edge = edge_count + 1;
      repeat (2) @(posedge clk);
      #0.5 hv_fault = 1'b0;
      repeat (2) @(posedge clk);
      #0.3 rst_n = 1'b1;
      repeat (QUIET) @(posedge clk);
      check("reset in the level: level held as rst_n falls", level_held, 1);
      check("reset in the level: level changes twice", level_edges.size(), 2);
      check("reset in the level: level rises at e_2", level_edge(0, edge_before), 2);
      check("reset in the level: level falls at a + 1", level_edge(1, reset_edge), 1);
      check("reset in the level: clear released", int'(clear_n), 1);
    end

    // Low pulse of rst_n that no edge samples
    // The clear falls at once and is held, and the level keeps its own timing.
    begin
      int edge_before;
      int clear_low;
      clear_records();
      $display("short reset pulse while the level is high");
      after_edge(0.5, edge_before);
      hv_fault = 1'b1;
      clear_seen_low = 1'b1;
      #0.5 hv_fault = 1'b0;
      repeat (2) @(posedge clk);
      #0.5 rst_n = 1'b0;
      #0.01 clear_low = !clear_n;
      #0.5 rst_n = 1'b1;
      repeat (QUIET) @(posedge clk);
      check("short reset: clear low at once", clear_low, 1);
      check("short reset: level rises at e_2", level_edge(0, edge_before), 2);
      check("short reset: level falls at e_5", level_edge(1, edge_before), 5);
      check("short reset: clear released two edges after the fall", clear_rise - edge_before, 7);
    end

    check("level changes between rising edges", between_edges, 0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(PERIOD * 2000);
    $display("watchdog: no end after 2000 cycles");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
