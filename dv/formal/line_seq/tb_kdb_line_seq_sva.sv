// Line sequencer properties in the simulator

`timescale 1ns / 1ps

module tb_kdb_line_seq_sva;
  import kdb_pkg::*;

  localparam kdb_cfg_t CFG = KDB_CFG_LAYOUT;
  localparam int ENTRIES = CFG.line_entries;
  localparam int LINES = 400;
  localparam int REPORT_EVERY = 50;
  localparam int WATCHDOG_CYCLES = 4000000;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  sample_en = 1'b0;
  logic                                  trigger = 1'b0;
  logic           [         RING_AW-1:0] holdoff = 10'(HOLDOFF_MIN);
  logic                                  push = 1'b0;
  kdb_desc_t                             desc = '0;
  logic                                  flush = 1'b0;
  logic           [                 1:0] queue_count;
  kdb_use_t                              table_use;
  kdb_setup_req_t                        setup_req;
  kdb_setup_rsp_t                        setup_rsp;
  logic                                  sample_we;
  logic           [         RING_AW-1:0] sample_addr;
  kdb_period_t                           period;
  kdb_line_t      [CFG.line_entries-1:0] line_tab;
  kdb_evt_t                              evt;

  always #1 clk = ~clk;

  kdb_line_seq #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_en_i  (sample_en),
      .trigger_i    (trigger),
      .holdoff_i    (holdoff),
      .push_i       (push),
      .desc_i       (desc),
      .flush_i      (flush),
      .queue_count_o(queue_count),
      .table_use_o  (table_use),
      .setup_req_o  (setup_req),
      .setup_rsp_i  (setup_rsp),
      .sample_we_o  (sample_we),
      .sample_addr_o(sample_addr),
      .period_o     (period),
      .line_tab_o   (line_tab),
      .evt_o        (evt)
  );

  // Setup stub
  int   setup_left;
  logic setup_sel;
  int   setup_latency;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_rsp  <= '0;
      setup_left <= -1;
      setup_sel  <= 1'b0;
    end else begin
      setup_rsp <= '0;
      if (setup_req.valid) begin
        setup_left <= setup_latency;
        setup_sel  <= setup_req.set_sel;
      end else if (setup_left == 0) begin
        setup_rsp  <= '{done: 1'b1, set_sel: setup_sel, cycles: 16'(setup_latency)};
        setup_left <= -1;
      end else if (setup_left > 0) begin
        setup_left <= setup_left - 1;
      end
    end
  end

  // Context sets held by lines
  logic [ENTRIES-1:0] holds_set0;
  logic [ENTRIES-1:0] holds_set1;
  logic [ENTRIES-1:0] owner_ok;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      holds_set0[e] = u_dut.has_set_q[e] && !u_dut.set_sel_q[e];
      holds_set1[e] = u_dut.has_set_q[e] && u_dut.set_sel_q[e];
      owner_ok[e] = !u_dut.has_set_q[e] || (u_dut.set_busy_q[u_dut.set_sel_q[e]]
          && int'(u_dut.set_owner_q[u_dut.set_sel_q[e]]) == e);
    end
  end

  // Properties
  int fails = 0;

  a_set0_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holds_set0))
  else begin
    fails++;
    $error("a_set0_one: context set 0 held by lines %b", holds_set0);
  end

  a_set1_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holds_set1))
  else begin
    fails++;
    $error("a_set1_one: context set 1 held by lines %b", holds_set1);
  end

  a_set_owner :
  assert property (@(posedge clk) disable iff (!rst_n) &owner_ok)
  else begin
    fails++;
    $error("a_set_owner: a line holds a set that is free or owned by another line");
  end

  a_set_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
      &u_dut.set_busy_q |-> u_dut.set_owner_q[0] != u_dut.set_owner_q[1])
  else begin
    fails++;
    $error("a_set_owners: one line owns both context sets");
  end

  a_table_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_dut.line_count) <= ENTRIES)
  else begin
    fails++;
    $error("a_table_max: %0d lines in the table", u_dut.line_count);
  end

  a_queue_max :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 2'd2)
  else begin
    fails++;
    $error("a_queue_max: %0d queued descriptors", queue_count);
  end

  // Next output of the same line
  property p_next_output;
    kdb_out_tag_t tag;
    @(posedge clk) disable iff (!rst_n) (period.start && period.tag.valid && !period.tag.last,
    tag = period.tag
    ) |=> (!period.start) [* 0: $] ##1 period.start && period.tag.valid && !period.tag.first &&
        period.tag.entry == tag.entry && period.tag.n == tag.n + 1'b1;
  endproperty

  a_next_output :
  assert property (p_next_output)
  else begin
    fails++;
    $error("a_next_output: output index did not step by one within a line");
  end

  // Next line in entry order
  property p_next_line;
    logic [2:0] entry;
    @(posedge clk) disable iff (!rst_n) (period.start && period.tag.valid && period.tag.last,
    entry = period.tag.entry
    ) |=> (!(period.start && period.tag.valid)) [* 0: $] ##1 period.start && period.tag.valid &&
        period.tag.first && period.tag.entry == 3'((entry + 1'b1) % ENTRIES);
  endproperty

  a_next_line :
  assert property (p_next_line)
  else begin
    fails++;
    $error("a_next_line: lines left the output order");
  end

  // Reachability
  int hits[8];

  c_both_sets :
  cover property (@(posedge clk) disable iff (!rst_n) &u_dut.set_busy_q) hits[0]++;
  c_set_handover :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.set_release != '0 ##[1:8] u_dut.set_assign)
    hits[1]++;
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(u_dut.line_count) == ENTRIES) hits[2]++;
  c_pop :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.pop) hits[3]++;
  c_truncate :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.truncate) hits[4]++;
  c_drop_turn :
  cover property (@(posedge clk) disable iff (!rst_n) period.start && period.tag.drop) hits[5]++;
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      period.start && period.tag.valid && period.tag.last
      ##1 (!period.start) [* 0: $] ##1 period.start && period.tag.valid && period.tag.first)
    hits[6]++;
  c_trig_full :
  cover property (@(posedge clk) disable iff (!rst_n) evt.flag[FLAG_TRIG_FULL]) hits[7]++;

  // Host
  int pushed = 0;
  int lines_out = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      push  = 1'b0;
      flush = 1'b0;
      if (queue_count < 2'd2 && $urandom_range(0, 99) < 5) begin
        push = 1'b1;
        desc = '0;
        desc.line_id = 8'(pushed);
        desc.beams = 3'd1;
        desc.depth = DEPTH_W
            '($urandom_range(0, 3) == 0 ? $urandom_range(256, 2000) : $urandom_range(256, 400));
        pushed++;
      end else if ($urandom_range(0, 9999) < 2) begin
        flush = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && period.start && period.tag.valid && period.tag.last) begin
      lines_out++;
      if (lines_out % REPORT_EVERY == 0) begin
        $display("line_seq: %0d of %0d lines out, %0d assertion failures", lines_out, LINES, fails);
      end
    end
  end

  // Accepted sample enables
  int accepted = 0;

  always @(posedge clk) begin
    if (u_dut.accept) accepted++;
  end

  // Sample enables
  initial begin
    forever begin
      @(negedge clk);
      sample_en = 1'b1;
      @(negedge clk);
      sample_en = 1'b0;
      repeat ($urandom_range(
          0, 99
      ) < 1 ? $urandom_range(
          3, 6
      ) : $urandom_range(
          6, 10
      ))
      @(negedge clk);
    end
  end

  // Triggers
  initial begin
    int wait_samples;
    int depth;
    int cycles;
    int unreached;
    int target;
    int burst = 0;
    holdoff = 10'($urandom_range(HOLDOFF_MIN, HOLDOFF_MAX));
    repeat (3) @(posedge clk);
    rst_n  = 1'b1;
    cycles = 0;
    while (lines_out < LINES && cycles < WATCHDOG_CYCLES) begin
      depth = (queue_count != '0) ? int'(u_dut.queue_head.depth) : 300;
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: wait_samples = depth;
        3:       wait_samples = depth + $urandom_range(1, 200);
        4:       wait_samples = $urandom_range(DEPTH_MIN, depth);
        5:       wait_samples = $urandom_range(1, 40);
        6:       burst = $urandom_range(6, 12);
        7:       wait_samples = $urandom_range(41, DEPTH_MIN - 1);
        8:       wait_samples = 0;
        default: wait_samples = depth + $urandom_range(0, 2000);
      endcase
      if (burst > 0) begin
        burst--;
        wait_samples = $urandom_range(1, 30);
      end
      setup_latency = $urandom_range(0, 19) == 0 ? $urandom_range(2000, 4000) :
          $urandom_range(50, 700);
      @(negedge clk);
      trigger = 1'b1;
      @(negedge clk);
      trigger = 1'b0;
      cycles += 2;
      target = accepted + wait_samples;
      while (accepted < target && cycles < WATCHDOG_CYCLES) begin
        @(negedge clk);
        cycles++;
      end
    end
    unreached = 0;
    foreach (hits[i]) begin
      if (hits[i] == 0) begin
        unreached++;
        $error("cover %0d never reached", i);
      end
    end
    if (lines_out < LINES) begin
      $error("only %0d of %0d lines came out", lines_out, LINES);
    end
    $display("line_seq: covers reached %0d of %0d, %0d lines pushed", $size(hits) - unreached,
             $size(hits), pushed);
    $display("%0d passed, %0d failed", (fails == 0 && unreached == 0 && lines_out >= LINES) ? 1 : 0,
             (fails == 0 && unreached == 0 && lines_out >= LINES) ? 0 : 1);
    $finish;
  end

endmodule
