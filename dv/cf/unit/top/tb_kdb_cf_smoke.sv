// Color-flow processor top-level smoke test

`timescale 1ns / 1ps

module tb_kdb_cf_smoke;

  localparam longint WATCHDOG = 60000;

  // Register addresses
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h008;
  localparam logic [11:0] ADDR_CTRL = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_FLAGS = 12'h014;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h018;
  localparam logic [11:0] ADDR_SHAPE = 12'h020;
  localparam logic [11:0] ADDR_GATES = 12'h024;
  localparam logic [11:0] ADDR_HOLD = 12'h028;
  localparam logic [11:0] ADDR_ENS_DELIVERED = 12'h040;
  localparam logic [11:0] ADDR_ENS_LOST = 12'h044;
  localparam logic [11:0] ADDR_BEATS_IDLE = 12'h04C;
  localparam logic [11:0] ADDR_COEF = 12'h400;
  localparam int FLAG_DELIVERED = 11;

  // Ensemble under test
  parameter int N = 4;
  parameter int M = 3;
  parameter int L = 2;
  parameter int B = 2;
  parameter int D = 16;
  parameter int W = 3;
  localparam int S = L * B;
  localparam int TAIL = W / 2;
  localparam int PIPELINE_DEPTH = 52;
  localparam int HANDOVER = 2;
  localparam int END_GAP = N * TAIL > M ? N * TAIL : M;
  localparam int FIRST_HOLD = N * (S - 1) * TAIL + HANDOVER;
  localparam int STEADY_HOLD = N * (S - 1) * TAIL + END_GAP + HANDOVER;
  localparam int ENSEMBLES = 6;
  localparam int BEATS_OUT = S * D;
  localparam logic [63:0] ZERO_WORD = 64'h0001_0000_0000_0000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        s_tvalid = 1'b0;
  logic        s_tready;
  logic [31:0] s_tdata = '0;
  logic [ 1:0] s_tid = '0;
  logic [ 1:0] s_tuser = '0;
  logic        s_tlast = 1'b0;
  logic        m_tvalid;
  logic        m_tready = 1'b1;
  logic [63:0] m_tdata;
  logic [ 4:0] m_tid;
  logic [ 1:0] m_tuser;
  logic        m_tlast;
  logic        irq;

  always #1.25 clk = ~clk;

  kdb_cf u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata (s_tdata),
      .s_axis_tid   (s_tid),
      .s_axis_tuser (s_tuser),
      .s_axis_tlast (s_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tid   (m_tid),
      .m_axis_tuser (m_tuser),
      .m_axis_tlast (m_tlast),
      .irq          (irq)
  );

  // Count cycles at rising edges
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Keep the results
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("  error %s: %s", test_name, what);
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

  // Drive one APB access from a falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    check(!pready, $sformatf("access to %03x ready without a wait state", addr));
    @(negedge clk);
    check(pready, $sformatf("access to %03x not ready after one wait state", addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, rdata, error);
    check(!error, $sformatf("write %03x = %08x failed", addr, data));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    logic error;
    apb(1'b0, addr, '0, rdata, error);
    check(!error && rdata == value, $sformatf("%s reads %08x, expected %08x", what, rdata, value));
  endtask

  // Collect the output beats and check their order
  int     beats_out = 0;
  longint first_out_cycle[ENSEMBLES];
  logic   zero_data = 1'b0;

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      automatic int ensemble = beats_out / BEATS_OUT;
      automatic int index = beats_out % BEATS_OUT;
      automatic int slot = index / D;
      automatic int gate = index % D;
      check(m_tid == 5'(slot), $sformatf("beat %0d: tid %0d, expected slot %0d", beats_out, m_tid,
                                         slot));
      check(m_tuser[0] == (gate == 0), $sformatf("beat %0d: tuser[0] %0b at gate %0d", beats_out,
                                                 m_tuser[0], gate));
      check(m_tuser[1] == (index == 0), $sformatf("beat %0d: tuser[1] %0b", beats_out,
                                                  m_tuser[1]));
      check(m_tlast == (gate == D - 1), $sformatf("beat %0d: tlast %0b at gate %0d", beats_out,
                                                  m_tlast, gate));
      check(m_tdata[63:51] == '0, $sformatf("beat %0d: reserved bits set", beats_out));
      if (zero_data) begin
        check(m_tdata == ZERO_WORD, $sformatf("beat %0d: %016x from zero input", beats_out,
                                              m_tdata));
      end
      if (index == 0 && ensemble < ENSEMBLES) first_out_cycle[ensemble] = cycle;
      beats_out++;
    end
  end

  // Check the output holds while stalled
  logic        stalled_q = 1'b0;
  logic [71:0] stalled_beat;

  always @(posedge clk) begin
    if (rst_n && stalled_q) begin
      check(m_tvalid && {m_tdata, m_tid, m_tuser, m_tlast} == stalled_beat,
            "output changed while stalled");
    end
    stalled_q    <= rst_n && m_tvalid && !m_tready;
    stalled_beat <= {m_tdata, m_tid, m_tuser, m_tlast};
  end

  // Track the fewest credits the reader held while the output was ready
  int fewest_credits = 1 << 30;
  bit track_credits = 1'b0;

  always @(posedge clk) begin
    if (track_credits && int'(u_dut.u_clutter.u_reader.credits_q) < fewest_credits) begin
      fewest_credits = int'(u_dut.u_clutter.u_reader.credits_q);
    end
  end

  // Send ensembles at one beat a cycle, beams interleaved beat by beat
  longint last_in_cycle[ENSEMBLES];
  longint held_cycles[ENSEMBLES];
  longint stalled_cycles[ENSEMBLES];

  task automatic send_beat(input logic [31:0] data, input int beam, input bit first,
                           input bit last, input int ensemble, input bit ensemble_first);
    s_tvalid = 1'b1;
    s_tdata  = data;
    s_tid    = 2'(beam);
    s_tuser  = {1'b0, first};
    s_tlast  = last;
    @(posedge clk);
    while (!s_tready) begin
      if (ensemble_first) held_cycles[ensemble]++;
      else stalled_cycles[ensemble]++;
      @(posedge clk);
    end
    last_in_cycle[ensemble] = cycle;
    #0.1;
    s_tvalid = 1'b0;
  endtask

  task automatic send_ensemble(input int ensemble, input bit zero);
    held_cycles[ensemble] = 0;
    stalled_cycles[ensemble] = 0;
    for (int n = 0; n < N; n++) begin
      for (int l = 0; l < L; l++) begin
        for (int g = 0; g < D; g++) begin
          for (int b = 0; b < B; b++) begin
            send_beat(zero ? '0 : $urandom(), b, g == 0, g == D - 1, ensemble,
                      n == 0 && l == 0 && g == 0 && b == 0);
          end
        end
      end
    end
  endtask

  task automatic wait_beats(input int count, input int limit);
    int waited = 0;
    while (beats_out < count && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(beats_out == count, $sformatf("%0d output beats, expected %0d", beats_out, count));
  endtask

  task automatic load_settings();
    write_reg(ADDR_SHAPE, {5'd0, 3'(B), 4'd0, 4'(L), 3'd0, 5'(M), 3'd0, 5'(N)});
    write_reg(ADDR_GATES, {12'd0, 4'(W), 5'd0, 11'(D)});
    write_reg(ADDR_HOLD, 32'd4000);
    for (int n = 0; n < N; n++) begin
      for (int m = 0; m < M; m++) begin
        write_reg(ADDR_COEF + 12'(4 * (16 * n + m)), n == m ? 32'h4000 : 32'hFFFF_E000);
      end
    end
  endtask

  // Test: registers in the first cycle after reset, one ensemble of zeros
  task automatic test_one_ensemble();
    begin_test("one_ensemble");
    // Hold reset over three edges, so that it passes the synchronizer
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    while (!u_dut.rst_sync_n) begin
      @(negedge clk);
      check(!pready && !s_tready && !m_tvalid && !irq, "port active in reset");
    end
    expect_reg(ADDR_ID, 32'h4B44_4346, "ID");
    expect_reg(ADDR_VERSION, 32'h0000_0001, "VERSION");
    expect_reg(ADDR_STATUS, 32'h1, "STATUS");
    load_settings();
    write_reg(ADDR_IRQ_MASK, 32'(1 << FLAG_DELIVERED));
    write_reg(ADDR_CTRL, 32'd1);
    zero_data = 1'b1;
    @(negedge clk);
    send_ensemble(0, 1'b1);
    wait_beats(BEATS_OUT, 20000);
    $display("latency from the last input beat to the first output beat: %0d cycles",
             first_out_cycle[0] - last_in_cycle[0]);
    check(first_out_cycle[0] - last_in_cycle[0] == N * (1 + TAIL) + M + PIPELINE_DEPTH,
          $sformatf("latency differs from N*(1+ceil((W-1)/2)) + M + %0d = %0d", PIPELINE_DEPTH,
                    N * (1 + TAIL) + M + PIPELINE_DEPTH));
    idle_cycles(4);
    check(irq, "no irq after the ensemble was delivered");
    expect_reg(ADDR_ENS_DELIVERED, 32'd1, "ENS_DELIVERED");
    end_test();
  endtask

  task automatic idle_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Test: back-to-back ensembles at one beat a cycle, the output stalled at random
  task automatic test_back_to_back();
    int count;
    begin_test("back_to_back");
    zero_data = 1'b0;
    count = beats_out;
    track_credits = 1'b1;
    fork
      for (int e = 0; e < ENSEMBLES - 1; e++) send_ensemble(e + 1, 1'b0);
    join
    wait_beats(count + (ENSEMBLES - 1) * BEATS_OUT, 40000);
    track_credits = 1'b0;
    idle_cycles(4);
    $display("fewest credits held by the reader with the output ready: %0d of %0d", fewest_credits,
             u_dut.CFG.fifo_depth);
    check(fewest_credits > 0, "the reader ran out of credits with the output ready");
    for (int e = 1; e < ENSEMBLES; e++) begin
      $display("ensemble %0d: first beat held %0d cycles, other beats %0d, latency %0d cycles", e,
               held_cycles[e], stalled_cycles[e], first_out_cycle[e] - last_in_cycle[e]);
    end
    // Check the first handover and the steady hold-off after it
    for (int e = 1; e < ENSEMBLES; e++) begin
      automatic int expected = e < 3 ? 0 : e == 3 ? FIRST_HOLD : STEADY_HOLD;
      $display("hold-off at a handover, ensemble %0d of the sequence: %0d cycles, expected %0d",
               e - 1, held_cycles[e] + stalled_cycles[e], expected);
      check(held_cycles[e] + stalled_cycles[e] == expected, $sformatf(
            "ensemble %0d held off %0d cycles, expected %0d (N %0d, M %0d, S %0d, D %0d, W %0d)",
            e - 1, held_cycles[e] + stalled_cycles[e], expected, N, M, S, D, W));
    end
    expect_reg(ADDR_ENS_DELIVERED, 32'(ENSEMBLES), "ENS_DELIVERED");
    expect_reg(ADDR_ENS_LOST, 32'd0, "ENS_LOST");
    end_test();
  endtask

  // Test: stalls on the output, then RUN cleared and the block idle
  task automatic test_stall_and_stop();
    int count;
    begin_test("stall_and_stop");
    count = beats_out;
    fork
      send_ensemble(0, 1'b0);
      begin
        while (beats_out < count + BEATS_OUT) begin
          @(negedge clk);
          m_tready = $urandom_range(0, 9) >= 3;
        end
        m_tready = 1'b1;
      end
    join
    write_reg(ADDR_CTRL, 32'd0);
    idle_cycles(100);
    check(beats_out == count + BEATS_OUT, $sformatf("%0d beats after the stalled ensemble",
                                                    beats_out - count));
    expect_reg(ADDR_STATUS, 32'h1, "STATUS after RUN cleared");
    s_tvalid = 1'b1;
    s_tuser  = 2'b01;
    @(posedge clk);
    #0.1 s_tvalid = 1'b0;
    idle_cycles(4);
    expect_reg(ADDR_BEATS_IDLE, 32'd1, "BEATS_IDLE");
    end_test();
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL watchdog: no finish after %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    void'($urandom(1));
    test_one_ensemble();
    test_back_to_back();
    test_stall_and_stop();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
