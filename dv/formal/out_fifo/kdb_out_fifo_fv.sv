// Output FIFO formal harness

module kdb_out_fifo_fv
  import kdb_pkg::*;
#(
    parameter int FIFO_DEPTH = 4,
    parameter int WAIT_MAX   = 2,
    parameter int CNT_W      = 5,
    parameter int PART       = 0
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    valid_i,
    input logic                                    drop_i,
    input logic                                    first_i,
    input logic                                    last_i,
    input logic                                    mark_i,
    input logic        [            2:0]           beams_i,
    input logic signed [2*MAX_BEAMS-1:0][IQ_W-1:0] data_i,
    input logic                                    tready_i
);

  localparam kdb_cfg_t CFG = '{channels: 16, beams: 2, line_entries: 8, fifo_depth: FIFO_DEPTH};
  localparam int PREFETCH = 4;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Terminal strap
  logic enable_q;

  always_ff @(posedge clk) begin
    enable_q <= enable_q;
  end

  logic                  tvalid;
  logic     [2*IQ_W-1:0] tdata;
  logic     [BEAM_W-1:0] tid;
  logic     [       1:0] tuser;
  logic                  tlast;
  kdb_evt_t              evt;

  kdb_out_fifo #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (enable_q),
      .valid_i      (valid_i),
      .drop_i       (drop_i),
      .first_i      (first_i),
      .last_i       (last_i),
      .mark_i       (mark_i),
      .beams_i      (beams_i),
      .data_i       (data_i),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready_i),
      .m_axis_tdata (tdata),
      .m_axis_tid   (tid),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast),
      .evt_o        (evt)
  );

  // Instants as the FIR sends them
  logic       in_line_q;
  logic [2:0] in_beams_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_line_q  <= 1'b0;
      in_beams_q <= '0;
    end else if (valid_i) begin
      in_line_q  <= !last_i;
      in_beams_q <= beams_i;
    end
  end

  always_comb begin
    if (rst_n && valid_i) begin
      assume (first_i == !in_line_q);
      assume (beams_i >= 3'd1 && beams_i <= 3'(MAX_BEAMS));
      assume (!in_line_q || beams_i == in_beams_q);
      assume (!drop_i || (first_i && last_i));
      assume (u_dut.queue_count_q < 2'd2 || u_dut.queue_pop);
    end
  end

  // Beats written and popped, one watched
  localparam int ADDR_W = $clog2(FIFO_DEPTH);
  localparam int PF_W = $clog2(PREFETCH);

  logic                  pop;
  kdb_beat_t             out_beat;
  logic      [CNT_W-1:0] wr_cnt_q;
  logic      [CNT_W-1:0] rd_cnt_q;
  logic      [CNT_W-1:0] watch_q;
  logic                  seen_q;
  kdb_beat_t             seen_beat_q;
  logic      [CNT_W-1:0] held;
  logic      [CNT_W-1:0] place;
  logic      [CNT_W-1:0] ram_place;
  logic                  in_flight;

  assign pop = tvalid && tready_i;
  assign out_beat = '{
          q: tdata[2*IQ_W-1:IQ_W],
          i: tdata[IQ_W-1:0],
          beam: tid,
          user: tuser,
          last: tlast
      };
  assign in_flight = u_dut.rd_pending_q || u_dut.bypass_q;
  assign held = CNT_W'(u_dut.count_q) + CNT_W'(u_dut.pf_count_q) + CNT_W'(in_flight);
  assign place = CNT_W'(watch_q - rd_cnt_q);
  assign ram_place = CNT_W'(place - CNT_W'(u_dut.pf_count_q) - CNT_W'(in_flight));

  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cnt_q <= '0;
      rd_cnt_q <= '0;
      seen_q   <= 1'b0;
    end else begin
      if (u_dut.wr_en) begin
        wr_cnt_q <= wr_cnt_q + 1'b1;
        if (wr_cnt_q == watch_q) begin
          seen_q <= 1'b1;
        end
      end
      if (pop) begin
        rd_cnt_q <= rd_cnt_q + 1'b1;
        if (rd_cnt_q == watch_q) begin
          seen_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.wr_en && wr_cnt_q == watch_q) begin
      seen_beat_q <= u_dut.wr_beat;
    end
  end

  // Beams, owed terminations and their wait
  logic      [MAX_BEAMS-1:0] open_q;
  logic      [MAX_BEAMS-1:0] owed_q;
  logic      [    CNT_W-1:0] wait_q;
  logic                      past_q = 1'b0;
  logic                      stall_q;
  logic      [   2*IQ_W+4:0] payload_q;
  kdb_beat_t                 wr_beat;

  assign wr_beat = u_dut.wr_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      wait_q <= '0;
    end else begin
      if (u_dut.wr_en) begin
        open_q[wr_beat.beam] <= !wr_beat.last;
      end
      if (u_dut.owed_q == '0 || u_dut.owed_write) begin
        wait_q <= '0;
      end else if (enable_q && tready_i) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    past_q    <= rst_n;
    owed_q    <= u_dut.owed_q;
    stall_q   <= tvalid && !tready_i;
    payload_q <= {tdata, tid, tuser, tlast};
  end

  // Stream side
  if (PART == 0 || PART == 1) begin : g_stream
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_held : assert (CNT_W'(wr_cnt_q - rd_cnt_q) == held);
        a_held_max : assert (held <= CNT_W'(FIFO_DEPTH + PREFETCH));
        a_order : assert (!(pop && rd_cnt_q == watch_q) || (seen_q && out_beat == seen_beat_q));
        if (past_q) begin
          a_tvalid_hold : assert (!stall_q || tvalid);
          a_payload_stable : assert (!stall_q || {tdata, tid, tuser, tlast} == payload_q);
        end
        // Invariants
        i_seen : assert (seen_q == (place < held));
        i_claimed : assert (CNT_W'(u_dut.pf_count_q) + CNT_W'(in_flight) <= CNT_W'(PREFETCH));
        i_fill_one : assert (!(u_dut.rd_pending_q && u_dut.bypass_q));
        i_bypass_empty : assert (!u_dut.bypass_q || u_dut.count_q == '0);
        i_count_max : assert (u_dut.count_q <= (ADDR_W + 1)'(FIFO_DEPTH));
        i_pf_ptr : assert (u_dut.pf_wr_q == PF_W'(u_dut.pf_rd_q + u_dut.pf_count_q));
        i_ram_ptr : assert (u_dut.wr_ptr_q == ADDR_W'(u_dut.rd_ptr_q + u_dut.count_q));
        i_in_pf :
        assert (!(seen_q && place < CNT_W'(u_dut.pf_count_q))
            || u_dut.pf_q[PF_W'(u_dut.pf_rd_q + place)] == seen_beat_q);
        i_in_read :
        assert (!(seen_q && place == CNT_W'(u_dut.pf_count_q) && u_dut.rd_pending_q)
            || u_dut.ram_rdata == seen_beat_q);
        i_in_bypass :
        assert (!(seen_q && place == CNT_W'(u_dut.pf_count_q) && u_dut.bypass_q)
            || u_dut.bypass_beat_q == seen_beat_q);
        i_in_ram :
        assert (!(seen_q && place >= CNT_W'(u_dut.pf_count_q) + CNT_W'(in_flight))
            || u_dut.u_ram.mem[ADDR_W'(u_dut.rd_ptr_q + ram_place)] == seen_beat_q);
      end
    end
  end

  // Writer side
  if (PART == 0 || PART == 2) begin : g_writer
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_line_start : assert (!u_dut.wr_en || wr_beat.user[0] == !open_q[wr_beat.beam]);
        a_owed_wait : assert (wait_q <= CNT_W'(WAIT_MAX));
        if (past_q) begin
          a_owed_once : assert ((u_dut.owed_q & ~owed_q) == '0 || owed_q == '0);
        end
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_stall : cover (past_q && stall_q && enable_q);
      c_full : cover (u_dut.full);
      c_overflow : cover (u_dut.beat_overflow);
      c_turn_owes : cover (u_dut.turn_owes);
      c_owed_write : cover (u_dut.owed_write && u_dut.owed_q != u_dut.beam_mask);
      c_owed_two : cover (past_q && owed_q != '0 && (owed_q & (owed_q - 1'b1)) != '0);
      c_owed_again : cover (past_q && owed_q == '0 && u_dut.owed_q != '0 && open_q != '0);
      c_line_drop : cover (u_dut.new_line && u_dut.drop_whole && u_dut.head_valid);
      c_watched_out : cover (pop && rd_cnt_q == watch_q && out_beat.last);
      c_watched_ram : cover (pop && rd_cnt_q == watch_q && seen_q && u_dut.rd_pending_q);
      c_wait_max : cover (wait_q == CNT_W'(WAIT_MAX));
      c_bypass : cover (u_dut.bypass);
      c_ram_read : cover (u_dut.rd_pending_q && pop);
      c_term_first : cover (pop && tlast && tuser == 2'b11 && tdata == '0);
      c_term_open : cover (u_dut.owed_write && open_q[wr_beat.beam]);
      c_last_beam : cover (pop && tid == 2'd3 && tlast);
    end
  end

endmodule
