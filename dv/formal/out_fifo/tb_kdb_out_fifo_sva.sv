// Output FIFO properties in the simulator

`timescale 1ns / 1ps

module tb_kdb_out_fifo_sva;
  import kdb_pkg::*;

  localparam int FIFO_DEPTH = 4;
  localparam int PREFETCH = 4;
  localparam int SCORE_MAX = 16;
  localparam int CYCLES = 40000;
  localparam int REPORT_EVERY = 10000;
  localparam kdb_cfg_t CFG = '{channels: 16, beams: 2, line_entries: 8, fifo_depth: FIFO_DEPTH};

  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  logic                                    valid = 1'b0;
  logic                                    drop = 1'b0;
  logic                                    first = 1'b0;
  logic                                    last = 1'b0;
  logic                                    mark = 1'b0;
  logic        [            2:0]           beams = 3'd1;
  logic signed [2*MAX_BEAMS-1:0][IQ_W-1:0] data = '0;
  logic                                    tready = 1'b0;
  logic                                    tvalid;
  logic        [     2*IQ_W-1:0]           tdata;
  logic        [     BEAM_W-1:0]           tid;
  logic        [            1:0]           tuser;
  logic                                    tlast;
  kdb_evt_t                                evt;

  always #1 clk = ~clk;

  kdb_out_fifo #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (1'b1),
      .valid_i      (valid),
      .drop_i       (drop),
      .first_i      (first),
      .last_i       (last),
      .mark_i       (mark),
      .beams_i      (beams),
      .data_i       (data),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tid   (tid),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast),
      .evt_o        (evt)
  );

  // Scoreboard of written beats
  logic                      pop;
  kdb_beat_t                 out_beat;
  kdb_beat_t                 wr_beat;
  logic                      wr_en;
  logic                      owed_write;
  logic      [MAX_BEAMS-1:0] owed;
  kdb_beat_t                 score_q       [SCORE_MAX];
  int                        score_rd_q;
  int                        score_count_q;
  kdb_beat_t                 expect_beat;
  int                        held;
  logic      [MAX_BEAMS-1:0] open_wr_q;
  logic      [MAX_BEAMS-1:0] open_out_q;

  assign pop = tvalid && tready;
  assign out_beat = '{
          q: tdata[2*IQ_W-1:IQ_W],
          i: tdata[IQ_W-1:0],
          beam: tid,
          user: tuser,
          last: tlast
      };
  assign wr_beat = u_dut.wr_beat;
  assign wr_en = u_dut.wr_en;
  assign owed_write = u_dut.owed_write;
  assign owed = u_dut.owed_q;
  assign expect_beat = score_q[score_rd_q];
  assign held = int'(u_dut.count_q) + int'(u_dut.pf_count_q) + int'(u_dut.rd_pending_q)
      + int'(u_dut.bypass_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_rd_q    <= 0;
      score_count_q <= 0;
      open_wr_q     <= '0;
      open_out_q    <= '0;
    end else begin
      if (wr_en) begin
        score_q[(score_rd_q+score_count_q)%SCORE_MAX] <= wr_beat;
        open_wr_q[wr_beat.beam] <= !wr_beat.last;
      end
      if (pop) begin
        score_rd_q <= (score_rd_q + 1) % SCORE_MAX;
        open_out_q[tid] <= !tlast;
      end
      score_count_q <= score_count_q + int'(wr_en) - int'(pop);
    end
  end

  // Properties
  int fails = 0;

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) score_count_q == held)
  else begin
    fails++;
    $error("a_held: %0d beats written and not popped, FIFO holds %0d", score_count_q, held);
  end

  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) held <= FIFO_DEPTH + PREFETCH)
  else begin
    fails++;
    $error("a_held_max: FIFO holds %0d", held);
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> score_count_q != 0 && out_beat == expect_beat)
  else begin
    fails++;
    $error("a_order: popped %h, expected %h", out_beat, expect_beat);
  end

  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else begin
    fails++;
    $error("a_tvalid_hold: tvalid dropped while stalled");
  end

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tid, tuser, tlast}
  ))
  else begin
    fails++;
    $error("a_payload_stable: payload changed while stalled");
  end

  a_line_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> wr_beat.user[0] == !open_wr_q[wr_beat.beam])
  else begin
    fails++;
    $error("a_line_start: beam %0d written with first %b", wr_beat.beam, wr_beat.user[0]);
  end

  a_stream_line_start :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> tuser[0] == !open_out_q[tid])
  else begin
    fails++;
    $error("a_stream_line_start: beam %0d left with first %b", tid, tuser[0]);
  end

  a_owed_once :
  assert property (@(posedge clk) disable iff (!rst_n) owed != '0 |=> (owed & ~$past(owed)) == '0)
  else begin
    fails++;
    $error("a_owed_once: a beam owed a second termination");
  end

  a_owed_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      not ((owed != '0 && !owed_write) throughout (tready [-> 3])))
  else begin
    fails++;
    $error("a_owed_wait: owed termination not written within three cycles of tready");
  end

  // Reachability
  int hits[9];

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready ##1 pop) hits[0]++;
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.full) hits[1]++;
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.beat_overflow) hits[2]++;
  c_turn_owes :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.turn_owes) hits[3]++;
  c_owed_two :
  cover property (@(posedge clk) disable iff (!rst_n) owed != '0 && (owed & (owed - 1'b1)) != '0)
    hits[4]++;
  c_line_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.new_line && u_dut.drop_whole && u_dut.head_valid)
    hits[5]++;
  c_owed_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      (owed != '0 && !owed_write) throughout (tready [-> 2]))
    hits[6]++;
  c_term_open :
  cover property (@(posedge clk) disable iff (!rst_n) owed_write && open_wr_q[wr_beat.beam])
    hits[7]++;
  c_ram_read :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.rd_pending_q && pop) hits[8]++;

  // Random lines and back pressure
  int in_left = 0;
  int stall_left = 0;

  initial begin
    int unreached;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CYCLES; cycle++) begin
      @(negedge clk);
      if (stall_left > 0) begin
        stall_left--;
        tready = 1'b0;
      end else begin
        tready = $urandom_range(0, 99) < 70;
        if ($urandom_range(0, 99) < 3) begin
          stall_left = $urandom_range(4, 40);
        end
      end
      valid = 1'b0;
      if ($urandom_range(0, 99) < 40 && (u_dut.queue_count_q < 2'd2 || u_dut.queue_pop)) begin
        valid = 1'b1;
        if (in_left == 0) begin
          beams = 3'($urandom_range(1, MAX_BEAMS));
          drop = $urandom_range(0, 99) < 15;
          in_left = drop ? 1 : $urandom_range(1, 6);
          first = 1'b1;
        end else begin
          first = 1'b0;
        end
        in_left--;
        last = in_left == 0;
        mark = $urandom_range(0, 99) < 20;
        foreach (data[k]) data[k] = IQ_W'($urandom);
      end
      if (cycle % REPORT_EVERY == 0) begin
        $display("out_fifo: %0d of %0d cycles, %0d assertion failures", cycle, CYCLES, fails);
      end
    end
    @(negedge clk);
    unreached = 0;
    foreach (hits[i]) begin
      if (hits[i] == 0) begin
        unreached++;
        $error("cover %0d never reached", i);
      end
    end
    $display("out_fifo: covers reached %0d of %0d", $size(hits) - unreached, $size(hits));
    $display("%0d passed, %0d failed", (fails == 0 && unreached == 0) ? 1 : 0,
             (fails == 0 && unreached == 0) ? 0 : 1);
    $finish;
  end

endmodule
