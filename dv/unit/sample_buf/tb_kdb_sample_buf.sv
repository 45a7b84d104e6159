// Sample buffer testbench

module tb_kdb_sample_buf;
  import kdb_pkg::*;

  localparam int ENVS = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  logic            clk;
  logic            start;
  int              seed;
  logic [ENVS-1:0] done;
  int              passed[ENVS];
  int              failed[ENVS];

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  kdb_sample_buf_env #(
      .CFG       (KDB_CFG_PRODUCT),
      .SLOT_DELAY(1),
      .NAME      ("product, slots 1 cycle after the enable")
  ) u_product_early (
      .clk   (clk),
      .seed  (seed),
      .start (start),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  kdb_sample_buf_env #(
      .CFG       (KDB_CFG_PRODUCT),
      .SLOT_DELAY(11),
      .NAME      ("product, slots 11 cycles after the enable")
  ) u_product_late (
      .clk   (clk),
      .seed  (seed + 1),
      .start (start),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  kdb_sample_buf_env #(
      .CFG       (KDB_CFG_LAYOUT),
      .SLOT_DELAY(4),
      .NAME      ("layout, slots 4 cycles after the enable")
  ) u_layout (
      .clk   (clk),
      .seed  (seed + 2),
      .start (start),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  initial begin
    int total_passed = 0;
    int total_failed = 0;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("sample buffer testbench, seed %0d", seed);
    #1 start = 1'b1;
    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("ERROR watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
        total_failed++;
      end
    join_any
    for (int env = 0; env < ENVS; env++) begin
      total_passed += passed[env];
      total_failed += failed[env];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "sample buffer testbench failed");
    $finish;
  end

endmodule
