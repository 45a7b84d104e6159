// Fault synchronizer unit testbench

`timescale 1ns / 1ps

module tb_kdb_tx_fault_sync;

  localparam realtime PERIOD = 2.5;
  localparam int QUIET = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic hv_fault = 1'b0;
  logic clear_n;
  logic fault;

  int   edge_count = 0;
  int   passed = 0;
  int   failed = 0;

  kdb_tx_fault_sync dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .hv_fault(hv_fault),
      .clear_n (clear_n),
      .fault   (fault)
  );

  // Run the clock and number its rising edges
  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Record the outputs just after each edge
  int fault_rise;
  int fault_fall;
  int clear_rise;
  bit clear_seen_low;

  always @(posedge clk) begin
    #0.2;
    if (fault && fault_rise < 0) fault_rise = edge_count;
    if (!fault && fault_rise >= 0 && fault_fall < 0) fault_fall = edge_count;
    if (clear_n && clear_seen_low && clear_rise < 0) clear_rise = edge_count;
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

    fault_rise = -1;
    fault_fall = -1;
    clear_rise = -1;
    clear_seen_low = 1'b0;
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
      fault_rise = -1;
      fault_fall = -1;
      clear_rise = -1;
      clear_seen_low = 1'b0;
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

    // Pulse during reset leaves nothing behind
    $display("pulse during reset");
    #0.4 rst_n = 1'b0;
    #0.5 hv_fault = 1'b1;
    #0.5 hv_fault = 1'b0;
    repeat (2) @(posedge clk);
    #0.3 rst_n = 1'b1;
    fault_rise = -1;
    repeat (QUIET) @(posedge clk);
    check("pulse in reset: level stays low", fault_rise, -1);
    check("pulse in reset: clear released", int'(clear_n), 1);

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
