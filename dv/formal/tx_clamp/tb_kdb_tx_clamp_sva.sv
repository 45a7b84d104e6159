// Transmit fault clamp properties in the simulator

`timescale 1ns / 1ps

module tb_kdb_tx_clamp_sva;
  import kdb_tx_pkg::*;

  localparam int ELEMENTS = 4;
  localparam int CYCLES = 40000;
  localparam int REPORT_EVERY = 10000;
  localparam kdb_tx_cfg_t CFG = '{
      elements: ELEMENTS,
      pages: KDB_TX_CFG.pages,
      events: KDB_TX_CFG.events,
      waveforms: KDB_TX_CFG.waveforms,
      runs: KDB_TX_CFG.runs,
      instances: KDB_TX_CFG.instances
  };

  logic                                                clk = 1'b0;
  logic                                                sample_clk = 1'b0;
  logic                                                rst_n = 1'b0;
  logic                                                hv_fault = 1'b0;
  kdb_tx_delay_wr_t                                    delay_wr = '0;
  kdb_tx_fire_ctrl_t                                   fire_ctrl = '0;
  kdb_tx_run_t      [CFG.waveforms-1:0][CFG.runs-1:0] wave;
  logic             [ON_TIME_W-1:0]                    on_time = '1;

  // Clock of 2.5 ns and a sampling clock eight times faster
  always #1.25 clk = ~clk;
  always #0.15625 sample_clk = ~sample_clk;

  // Units as the top level connects them
  logic                rst_sync_n;
  logic                clear_n;
  logic                fault;
  logic [ELEMENTS-1:0] tx_p;
  logic [ELEMENTS-1:0] tx_n;
  logic                tx_active;
  kdb_tx_fire_status_t fire_status;
  kdb_tx_evt_t         fire_evt;

  kdb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  kdb_tx_fault_sync u_fault_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .hv_fault  (hv_fault),
      .clear_n   (clear_n),
      .fault     (fault)
  );

  kdb_tx_fire #(
      .CFG(CFG)
  ) u_fire (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .clear_n   (clear_n),
      .delay_wr_i(delay_wr),
      .ctrl_i    (fire_ctrl),
      .status_o  (fire_status),
      .wave_i    (wave),
      .on_time_i (on_time),
      .tx_p      (tx_p),
      .tx_n      (tx_n),
      .tx_active (tx_active),
      .evt_o     (fire_evt)
  );

  // Properties, sampled eight times a clock so that the gaps between edges count
  int fails = 0;
  logic quiet;

  assign quiet = tx_p == '0 && tx_n == '0 && !tx_active;

  a_never_both :
  assert property (@(posedge sample_clk) (tx_p & tx_n) == '0)
  else begin
    fails++;
    $error("a_never_both: tx_p %b tx_n %b", tx_p, tx_n);
  end

  a_fault_clear :
  assert property (@(posedge sample_clk) hv_fault |-> !clear_n)
  else begin
    fails++;
    $error("a_fault_clear: clear released with hv_fault high");
  end

  a_fault_quiet :
  assert property (@(posedge sample_clk) hv_fault |-> quiet)
  else begin
    fails++;
    $error("a_fault_quiet: tx_p %b tx_n %b tx_active %b with hv_fault high", tx_p, tx_n, tx_active);
  end

  a_clear_quiet :
  assert property (@(posedge sample_clk) !clear_n |-> quiet)
  else begin
    fails++;
    $error("a_clear_quiet: output driven under the clear");
  end

  a_reset_quiet :
  assert property (@(posedge sample_clk) !rst_n |-> quiet)
  else begin
    fails++;
    $error("a_reset_quiet: output driven in reset");
  end

  // Reachability
  int driven_p = 0;
  int driven_n = 0;
  int faults_while_driving = 0;
  int releases = 0;

  c_drive_p :
  cover property (@(posedge clk) clear_n && tx_p != '0) driven_p++;
  c_drive_n :
  cover property (@(posedge clk) clear_n && tx_n != '0) driven_n++;
  c_fault_while_driving :
  cover property (@(posedge sample_clk) $rose(hv_fault) && $past(tx_p != '0 || tx_n != '0)) faults_while_driving++;
  c_release :
  cover property (@(posedge clk) $rose(clear_n) && rst_n) releases++;

  // Random waveforms of short runs
  task automatic load_waves();
    for (int w = 0; w < CFG.waveforms; w++) begin
      for (int r = 0; r < CFG.runs; r++) begin
        wave[w][r].level  = kdb_tx_level_e'($urandom_range(0, 3));
        wave[w][r].length = RUN_LEN_W'($urandom_range(0, 6));
      end
      wave[w][0].level = $urandom_range(0, 1) ? LEVEL_POS : LEVEL_NEG;
      wave[w][$urandom_range(4, 20)].level = LEVEL_END;
    end
  endtask

  // Stimulus: delay writes, starts, clamps, faults between edges and resets
  // The sequencer clamps every channel once the synchronized fault is high and
  // until a new run, so the stimulus holds the clamp in the same way.
  logic halted = 1'b0;

  initial begin
    load_waves();
    $display("transmit clamp properties, %0d cycles", CYCLES);
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      delay_wr        = '0;
      delay_wr.valid  = $urandom_range(0, 3) == 0;
      delay_wr.index  = ELEM_W'($urandom_range(0, ELEMENTS - 1));
      delay_wr.enable = $urandom_range(0, 7) != 0;
      delay_wr.delay  = DELAY_W'($urandom_range(0, 12));
      fire_ctrl       = '0;
      fire_ctrl.start = $urandom_range(0, 59) == 0;
      fire_ctrl.waveform = WAVE_SEL_W'($urandom_range(0, CFG.waveforms - 1));
      fire_ctrl.clamp = $urandom_range(0, 199) == 0 || halted;
      if (fault) begin
        halted = 1'b1;
      end else if (halted && clear_n && $urandom_range(0, 19) == 0) begin
        halted = 1'b0;
      end
      if ($urandom_range(0, 999) == 0) load_waves();
      if ($urandom_range(0, 399) == 0) begin
        #($urandom_range(1, 240) * 0.01);
        hv_fault = 1'b1;
        #($urandom_range(1, 600) * 0.01);
        hv_fault = 1'b0;
      end
      if ($urandom_range(0, 2999) == 0) begin
        #($urandom_range(1, 100) * 0.01);
        rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #0.3 rst_n = 1'b1;
      end
      if (cycle % REPORT_EVERY == REPORT_EVERY - 1) begin
        $display("cycle %0d: %0d assertion failures", cycle + 1, fails);
      end
    end

    // Every cover must be hit
    $display("covers: drive_p %0d, drive_n %0d, fault while driving %0d, release %0d",
             driven_p, driven_n, faults_while_driving, releases);
    if (driven_p == 0 || driven_n == 0 || faults_while_driving == 0 || releases == 0) begin
      fails++;
      $error("a cover was not reached");
    end
    $display("%0d passed, %0d failed", fails == 0 ? 1 : 0, fails == 0 ? 0 : 1);
    $finish;
  end

endmodule
