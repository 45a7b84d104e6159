// Ensemble buffer properties in simulation

module tb_kdb_cf_buffers_sva
  import kdb_cf_pkg::*;
#(
    parameter int PHASES = 12,
    parameter int CYCLES = 3000
);

  localparam kdb_cf_cfg_t CFG = '{capacity: 64, macro_words: 32, lanes: 2, fifo_depth: 4};
  localparam int FIFO_DEPTH = 4;
  localparam int TOTAL_W = ADDR_W + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Stimulus
  logic                           tvalid;
  logic             [ BEAT_W-1:0] tdata;
  logic             [  TID_W-1:0] tid;
  logic             [TUSER_W-1:0] tuser;
  logic                           tlast;
  logic                           tready;
  logic                           credit_return;
  kdb_cf_settings_t               settings;

  // Ingest, memory and reader
  kdb_cf_wr_req_t                 wr;
  kdb_cf_full_t                   full;
  kdb_cf_read_ctl_t               read_ctl;
  kdb_cf_page_evt_t               ingest_page;
  kdb_cf_events_t                 events;
  kdb_cf_status_t                 status;
  kdb_cf_rd_req_t                 rd_req;
  kdb_cf_rd_rsp_t                 rd_rsp;
  logic                           beat_valid;
  logic                           beat_first;
  logic                           beat_last;
  logic             [ROUND_W-1:0] beat_round;
  logic                           beat_page;
  kdb_cf_tag_t                    beat_tag;
  logic                           active;

  kdb_cf_ingest #(
      .CFG(CFG)
  ) u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(tvalid),
      .s_axis_tready(tready),
      .s_axis_tdata (tdata),
      .s_axis_tid   (tid),
      .s_axis_tuser (tuser),
      .s_axis_tlast (tlast),
      .settings_i   (settings),
      .wr_o         (wr),
      .full_o       (full),
      .read_ctl_i   (read_ctl),
      .page_evt_o   (ingest_page),
      .events_o     (events),
      .status_o     (status)
  );

  kdb_cf_ens_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .wr_i (wr),
      .rd_i (rd_req),
      .rd_o (rd_rsp)
  );

  kdb_cf_clutter_reader #(
      .CFG(CFG)
  ) u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .full_i         (full),
      .read_ctl_o     (read_ctl),
      .rd_req_o       (rd_req),
      .credit_return_i(credit_return),
      .beat_valid_o   (beat_valid),
      .beat_first_o   (beat_first),
      .beat_last_o    (beat_last),
      .beat_round_o   (beat_round),
      .beat_page_o    (beat_page),
      .beat_tag_o     (beat_tag),
      .active_o       (active)
  );

  // Buffer taken by the reader, the next address it must read and its size
  logic                            held_q;
  logic                            held_buffer_q;
  logic              [ ADDR_W-1:0] next_addr_q;
  logic              [TOTAL_W-1:0] total_q;
  logic              [TOTAL_W-1:0] offered_total;
  kdb_cf_buf_state_e [BUFFERS-1:0] state;

  assign offered_total = TOTAL_W'(full.ens.rounds * full.ens.lines * full.ens.beams * full.ens.gates);
  assign state = status.buffer_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= 1'b0;
      held_buffer_q <= 1'b0;
      next_addr_q   <= '0;
      total_q       <= '0;
    end else begin
      if (read_ctl.release_buffer) begin
        held_q <= 1'b0;
      end
      if (rd_req.re) begin
        next_addr_q <= next_addr_q + 1'b1;
      end
      if (read_ctl.take) begin
        held_q        <= 1'b1;
        held_buffer_q <= full.buffer;
        next_addr_q   <= '0;
        total_q       <= offered_total;
      end
    end
  end

  int fails = 0;

  // A buffer is never written and read in one cycle
  a_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr.we && rd_req.re && wr.buffer == rd_req.buffer))
  else begin
    fails++;
    $error("a_no_clash: write and read of buffer %0d", wr.buffer);
  end

  // Every gate of a taken buffer is read once, in address order
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.re |-> held_q && rd_req.buffer == held_buffer_q)
  else begin
    fails++;
    $error("a_read_held: read of buffer %0d not taken", rd_req.buffer);
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.re |-> rd_req.addr == next_addr_q)
  else begin
    fails++;
    $error("a_read_order: read %0d, expected %0d", rd_req.addr, next_addr_q);
  end

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req.re |-> TOTAL_W'(next_addr_q) < total_q)
  else begin
    fails++;
    $error("a_read_range: read %0d of %0d", next_addr_q, total_q);
  end

  a_release_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_ctl.release_buffer |-> rd_req.re && TOTAL_W'(next_addr_q) + 1'b1 == total_q)
  else begin
    fails++;
    $error("a_release_last: release at read %0d of %0d", next_addr_q, total_q);
  end

  a_last_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.re && TOTAL_W'(next_addr_q) + 1'b1 == total_q |-> read_ctl.release_buffer)
  else begin
    fails++;
    $error("a_last_released: last read without release");
  end

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) read_ctl.take |-> !held_q)
  else begin
    fails++;
    $error("a_take_one: second buffer taken");
  end

  // A full buffer is never lost or overwritten
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr.we |-> state[wr.buffer] != BUF_FULL && state[wr.buffer] != BUF_READING
      && !(held_q && held_buffer_q == wr.buffer))
  else begin
    fails++;
    $error("a_write_owned: write to buffer %0d in state %0d", wr.buffer, state[wr.buffer]);
  end

  a_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      full.valid == (state[0] == BUF_FULL || state[1] == BUF_FULL))
  else begin
    fails++;
    $error("a_offered: full buffer not offered");
  end

  a_offered_full :
  assert property (@(posedge clk) disable iff (!rst_n) full.valid |-> state[full.buffer] == BUF_FULL)
  else begin
    fails++;
    $error("a_offered_full: offered buffer %0d not full", full.buffer);
  end

  a_take_full :
  assert property (@(posedge clk) disable iff (!rst_n) read_ctl.take |-> full.valid)
  else begin
    fails++;
    $error("a_take_full: take with nothing offered");
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    a_reading_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[buffer] == BUF_READING) == (held_q && held_buffer_q == 1'(buffer)))
    else begin
      fails++;
      $error("a_reading_held: buffer %0d reading %0d, taken %0d", buffer,
             state[buffer] == BUF_READING, held_q && held_buffer_q == 1'(buffer));
    end

    a_full_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[buffer] == BUF_FULL ##1 state[buffer] != BUF_FULL |->
        $past(
        read_ctl.take && full.buffer == 1'(buffer)
    ) && state[buffer] == BUF_READING)
    else begin
      fails++;
      $error("a_full_taken: buffer %0d left full without a take", buffer);
    end
  end

  a_offer_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(full.valid && held_q && full.buffer == held_buffer_q))
  else begin
    fails++;
    $error("a_offer_not_held: buffer %0d offered while taken", full.buffer);
  end

  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      full.valid && !read_ctl.take |=> full == $past(
      full
  ))
  else begin
    fails++;
    $error("a_offer_stable: offer changed before it was taken");
  end

  a_released_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_ctl.release_buffer |=> state[$past(
      held_buffer_q
  )] inside {BUF_FREE, BUF_FILLING})
  else begin
    fails++;
    $error("a_released_free: released buffer not free");
  end

  // Reachability
  int hits[7];

  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) read_ctl.take) hits[0]++;
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) read_ctl.release_buffer) hits[1]++;
  c_write_while_reading :
  cover property (@(posedge clk) disable iff (!rst_n) wr.we && rd_req.re) hits[2]++;
  c_both_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      state[0] == BUF_READING && state[1] == BUF_FULL)
    hits[3]++;
  c_second_take :
  cover property (@(posedge clk) disable iff (!rst_n) read_ctl.take && full.buffer == 1'b1)
    hits[4]++;
  c_holding :
  cover property (@(posedge clk) disable iff (!rst_n) status.holding) hits[5]++;
  c_lost :
  cover property (@(posedge clk) disable iff (!rst_n) events.lost) hits[6]++;

  // Credits come back at random for gates the reader started
  logic [1:0] credit_odds;

  always_ff @(posedge clk) begin
    credit_odds <= 2'($urandom);
  end

  assign credit_return = rst_n && int'(u_reader.credits_q) < FIFO_DEPTH && credit_odds == '0;

  // Send one beat, held until taken
  task automatic send(input logic [TID_W-1:0] beat_tid, input logic first, input logic last,
                      input int gap_odds);
    while ($urandom_range(
        0, 99
    ) < gap_odds) begin
      @(posedge clk);
    end
    tvalid <= 1'b1;
    tdata  <= $urandom;
    tid    <= beat_tid;
    tuser  <= {1'b0, first};
    tlast  <= last;
    do @(posedge clk); while (!tready);
    tvalid <= 1'b0;
  endtask

  // Send one firing, beams one after another or beat by beat
  task automatic send_firing(input int beams, input int gates, input int error_odds,
                             input int gap_odds);
    int length[BEAMS_MAX];
    for (int beam = 0; beam < beams; beam++) begin
      length[beam] = gates;
      if ($urandom_range(0, 99) < error_odds) begin
        length[beam] = $urandom_range(1, gates + 3);
      end
    end
    if ($urandom_range(0, 1) == 0) begin
      for (int beam = 0; beam < beams; beam++) begin
        for (int gate = 0; gate < length[beam]; gate++) begin
          send(TID_W'(beam), gate == 0, gate == length[beam] - 1, gap_odds);
        end
      end
    end else begin
      for (int gate = 0; gate < gates + 3; gate++) begin
        for (int beam = 0; beam < beams; beam++) begin
          if (gate < length[beam]) begin
            send(TID_W'(beam), gate == 0, gate == length[beam] - 1, gap_odds);
          end
        end
      end
    end
    if ($urandom_range(0, 99) < error_odds) begin
      send(TID_W'($urandom_range(0, BEAMS_MAX - 1)), 1'b0, 1'b0, gap_odds);
    end
  endtask

  // Pick a shape within the register checks and the capacity
  task automatic pick_shape();
    int rounds;
    int lines;
    int beams;
    do begin
      rounds = $urandom_range(ROUNDS_MIN, 8);
      lines  = $urandom_range(1, 4);
      beams  = $urandom_range(1, BEAMS_MAX);
    end while (rounds * lines * beams * GATES_MIN > CFG.capacity);
    settings.ens.rounds = N_W'(rounds);
    settings.ens.rows = N_W'(2);
    settings.ens.lines = L_W'(lines);
    settings.ens.beams = B_W'(beams);
    settings.ens.gates = D_W'($urandom_range(GATES_MIN, CFG.capacity / (rounds * lines * beams)));
    settings.ens.window = W_W'($urandom_range(1, WINDOW_MAX));
    settings.hold = HOLD_W'($urandom_range(0, 40));
  endtask

  // Random phases, each from reset with its own shape
  int cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    int unreached;
    int phase_end;
    tvalid   = 1'b0;
    tdata    = '0;
    tid      = '0;
    tuser    = '0;
    tlast    = 1'b0;
    settings = '0;
    for (int phase = 0; phase < PHASES; phase++) begin
      rst_n = 1'b0;
      settings.run = 1'b0;
      pick_shape();
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      repeat (2) @(posedge clk);
      settings.run <= 1'b1;
      phase_end = cycle + CYCLES;
      while (cycle < phase_end) begin
        settings.ens.page <= 1'($urandom);
        send_firing(int'(settings.ens.beams), int'(settings.ens.gates), phase % 3 == 2 ? 10 : 0,
                    phase % 2 == 0 ? 10 : 60);
        if ($urandom_range(0, 199) == 0) begin
          settings.run <= 1'b0;
          repeat ($urandom_range(1, 20)) @(posedge clk);
          settings.run <= 1'b1;
        end
      end
      $display("buffers: phase %0d, N %0d L %0d B %0d D %0d, cycle %0d, %0d assertion failures",
               phase, settings.ens.rounds, settings.ens.lines, settings.ens.beams,
               settings.ens.gates, cycle, fails);
    end
    unreached = 0;
    for (int i = 0; i < $size(hits); i++) begin
      if (hits[i] == 0) begin
        unreached++;
        $error("cover %0d never reached", i);
      end
    end
    $display("buffers: covers reached %0d of %0d", $size(hits) - unreached, $size(hits));
    if (fails == 0 && unreached == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
