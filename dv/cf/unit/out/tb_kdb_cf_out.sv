// Output unit testbench

module tb_kdb_cf_out;
  import kdb_cf_pkg::*;

  parameter int SEED = 1;
  parameter int CYCLES = 20000;

  localparam kdb_cf_cfg_t CFG = KDB_CF_CFG;
  localparam int DEPTH = CFG.fifo_depth;
  localparam int WATCHDOG = 200_000;

  typedef enum int {
    C_ORDER,
    C_CREDITS,
    C_DELIVERED,
    C_HOLD,
    C_RESET,
    C_EMPTY,
    C_FULL,
    C_FIRST_AFTER_RESET,
    C_DRAIN,
    CASES
  } case_e;

  string case_names[CASES] = '{
      "order_and_data",
      "credit_per_beat",
      "delivered_event",
      "hold_until_taken",
      "valid_low_in_reset",
      "empty_indication",
      "fills_to_depth",
      "beat_in_first_cycle_after_reset",
      "drain_at_end"
  };

  logic clk;
  logic rst_n;
  kdb_cf_est_t est;
  logic credit_return;
  logic delivered;
  logic empty;
  logic tvalid;
  logic tready;
  logic [OUT_W-1:0] tdata;
  logic [SLOT_W-1:0] tid;
  logic [OUT_TUSER_W-1:0] tuser;
  logic tlast;

  int cycle = 0;
  int errors[CASES];
  int checks[CASES];
  kdb_cf_est_t queue[$];
  int credits = DEPTH;
  int most_held = 0;
  int sent = 0;
  int taken = 0;
  bit last_handshake = 1'b0;
  bit last_ens_last = 1'b0;
  bit last_stall = 1'b0;
  logic [OUT_W+SLOT_W+OUT_TUSER_W:0] last_beat;
  bit after_reset = 1'b0;
  bit reset_seen = 1'b0;
  int ready_percent = 100;
  int send_percent = 100;

  kdb_cf_out dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .est_i          (est),
      .credit_return_o(credit_return),
      .delivered_o    (delivered),
      .empty_o        (empty),
      .m_axis_tvalid  (tvalid),
      .m_axis_tready  (tready),
      .m_axis_tdata   (tdata),
      .m_axis_tid     (tid),
      .m_axis_tuser   (tuser),
      .m_axis_tlast   (tlast)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: no end after %0d cycles", WATCHDOG);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  function automatic void check(case_e which, bit ok, string message);
    checks[which]++;
    if (!ok) begin
      errors[which]++;
      if (errors[which] <= 5) $display("%s: %s at cycle %0d", case_names[which], message, cycle);
    end
  endfunction

  // Check at the falling edge, where the inputs and outputs of the next rising edge are settled
  always @(negedge clk) begin
    if (rst_n === 1'b0) reset_seen = 1'b1;
    if (!reset_seen) begin
      // Outputs are unknown before the first reset
    end else if (!rst_n) begin
      check(C_RESET, tvalid === 1'b0 && credit_return === 1'b0 && delivered === 1'b0,
            "an output is high in reset");
      last_handshake = 1'b0;
      last_stall = 1'b0;
    end else begin
      // Pulses of the previous rising edge
      check(C_CREDITS, credit_return === last_handshake,
            "credit pulse does not match a taken beat");
      check(C_DELIVERED, delivered === (last_handshake && last_ens_last),
            "delivered does not match an ensemble's last beat");
      if (last_stall) begin
        check(C_HOLD, tvalid === 1'b1 && {tdata, tid, tuser, tlast} === last_beat,
              "a stalled beat changed or left");
      end
      check(C_EMPTY, empty === (queue.size() == 0) && tvalid === (queue.size() != 0),
            "empty or valid disagrees with the beats held");

      // Beat taken at the next rising edge
      last_handshake = tvalid === 1'b1 && tready === 1'b1;
      last_stall = tvalid === 1'b1 && tready !== 1'b1;
      last_beat = {tdata, tid, tuser, tlast};
      last_ens_last = 1'b0;
      if (last_handshake) begin
        kdb_cf_est_t want;
        want = queue.pop_front();
        last_ens_last = want.ens_last;
        taken++;
        check(C_ORDER,
              tdata === OUT_W'(want.data) && tid === want.slot
              && tuser === {want.ens_first, want.slot_first} && tlast === want.slot_last,
              $sformatf(
              "beat %0d differs: got %h tid %0d tuser %b tlast %b", taken, tdata, tid, tuser, tlast
              ));
      end
      if (est.valid === 1'b1) begin
        queue.push_back(est);
        sent++;
        if (after_reset) begin
          check(C_FIRST_AFTER_RESET, 1'b1, "");
          after_reset = 1'b0;
        end
      end
      if (queue.size() > most_held) most_held = queue.size();
    end
  end

  // Send beats while credits last, at the phase's rate
  task automatic send_cycle();
    kdb_cf_est_t beat;
    if (rst_n && credit_return === 1'b1) credits++;
    beat = '0;
    if (credits > 0 && $urandom_range(99, 0) < send_percent) begin
      beat.valid = 1'b1;
      beat.data = kdb_cf_out_word_t'({$urandom(), $urandom()});
      beat.slot = SLOT_W'($urandom());
      {beat.slot_first, beat.slot_last, beat.ens_first} = 3'($urandom());
      beat.ens_last = $urandom_range(7, 0) == 0;
      credits--;
    end
    est = beat;
    tready = $urandom_range(99, 0) < ready_percent;
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      send_cycle();
      @(posedge clk);
      #0.1;
    end
  endtask

  task automatic report();
    int passed = 0;
    int failed = 0;
    for (int which = 0; which < CASES; which++) begin
      if (checks[which] == 0) begin
        failed++;
        $display("FAIL %s: nothing checked", case_names[which]);
      end else if (errors[which] != 0) begin
        failed++;
        $display("FAIL %s: %0d of %0d checks", case_names[which], errors[which], checks[which]);
      end else begin
        passed++;
        $display("pass %s: %0d checks", case_names[which], checks[which]);
      end
    end
    $display("%0d beats sent, %0d taken, at most %0d held", sent, taken, most_held);
    $display("%0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    process::self().srandom(SEED);
    void'($urandom(SEED));
    est = '0;
    tready = 1'b0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    after_reset = 1'b1;
    #0.1;

    // Phases of output readiness and input rate
    for (int phase = 0; phase < CYCLES / 500; phase++) begin
      case (phase % 6)
        0: begin
          ready_percent = 100;
          send_percent  = 100;
        end
        1: begin
          ready_percent = 70;
          send_percent  = 100;
        end
        2: begin
          ready_percent = 50;
          send_percent  = 60;
        end
        3: begin
          ready_percent = 0;
          send_percent  = 100;
        end
        4: begin
          ready_percent = 10;
          send_percent  = 100;
        end
        default: begin
          ready_percent = 90;
          send_percent  = 30;
        end
      endcase
      $display("phase %0d: ready %0d%%, send %0d%%", phase, ready_percent, send_percent);
      if (phase == 9) begin
        // Reset in traffic with the FIFO part full
        run_cycles(137);
        $display("reset in traffic with %0d beats held", queue.size());
        #0.2 rst_n = 1'b0;
        #0.1;
        check(C_RESET, tvalid === 1'b0, "valid stays high after reset asserts");
        queue.delete();
        credits = DEPTH;
        est = '0;
        est.valid = 1'b1;
        @(posedge clk);
        #0.1;
        check(C_RESET, tvalid === 1'b0, "a beat was taken in reset");
        @(posedge clk);
        #0.3 rst_n = 1'b1;
        after_reset = 1'b1;
        credits = DEPTH;
        send_percent = 100;
        #0.1;
        run_cycles(363);
      end else begin
        run_cycles(500);
      end
    end

    // Drain
    ready_percent = 100;
    send_percent  = 0;
    run_cycles(DEPTH * 2 + 10);
    check(C_DRAIN, queue.size() == 0 && credits == DEPTH && empty === 1'b1, $sformatf(
          "%0d beats left, %0d credits", queue.size(), credits));
    check(C_FULL, most_held == DEPTH, $sformatf("at most %0d beats held", most_held));
    report();
    $finish;
  end

endmodule
