// Output FIFO and stream

module kdb_out_fifo
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    enable_i,
    input  logic                                    valid_i,
    input  logic                                    drop_i,
    input  logic                                    first_i,
    input  logic                                    last_i,
    input  logic                                    mark_i,
    input  logic        [            2:0]           beams_i,
    input  logic signed [2*MAX_BEAMS-1:0][IQ_W-1:0] data_i,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic        [     2*IQ_W-1:0]           m_axis_tdata,
    output logic        [     BEAM_W-1:0]           m_axis_tid,
    output logic        [            1:0]           m_axis_tuser,
    output logic                                    m_axis_tlast,
    output kdb_evt_t                                evt_o
);

  localparam int DEPTH = CFG.fifo_depth;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = ADDR_W + 1;
  localparam int BEAT_W = $bits(kdb_beat_t);
  localparam int QUEUE_DEPTH = 2;
  localparam int PREFETCH = 4;
  localparam int PREFETCH_W = $clog2(PREFETCH);

  typedef struct packed {
    logic                             drop;
    logic                             first;
    logic                             last;
    logic                             mark;
    logic [2:0]                       beams;
    logic [2*MAX_BEAMS-1:0][IQ_W-1:0] data;
  } instant_t;

  // Active beams of an instant
  function automatic int beams_of(logic [2:0] beams);
    return (int'(beams) > MAX_BEAMS) ? MAX_BEAMS : int'(beams);
  endfunction

  // Instants waiting for the writer
  instant_t [QUEUE_DEPTH-1:0] queue_q;
  logic [1:0] queue_count_q;
  logic queue_rd_q;
  logic queue_wr_q;
  logic queue_pop;
  instant_t head;

  assign head = queue_q[queue_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_rd_q    <= 1'b0;
      queue_wr_q    <= 1'b0;
    end else begin
      if (valid_i) begin
        queue_wr_q <= !queue_wr_q;
      end
      if (queue_pop) begin
        queue_rd_q <= !queue_rd_q;
      end
      queue_count_q <= queue_count_q + valid_i - queue_pop;
    end
  end

  // A dropped line's turn is stored as a marked one-instant line of zero beats,
  // so its terminations are written like beats and owed only if they do not fit.
  always_ff @(posedge clk) begin
    if (valid_i) begin
      queue_q[queue_wr_q] <= '{
          drop: drop_i,
          first: first_i || drop_i,
          last: last_i || drop_i,
          mark: mark_i || drop_i,
          beams: beams_i,
          data: drop_i ? '0 : data_i
      };
    end
  end

  // Macro occupancy
  logic [COUNT_W-1:0] count_q;
  logic full;

  assign full = count_q == COUNT_W'(DEPTH);

  // Writer: one beam of the head instant per cycle
  logic [BEAM_W-1:0] beam_q;
  logic [MAX_BEAMS-1:0] owed_q;
  logic [MAX_BEAMS-1:0] owed_first_q;
  logic [MAX_BEAMS-1:0] started_q;
  logic whole_drop_q;
  logic overflow_q;

  logic head_valid;
  logic head_last_beam;
  logic new_line;
  logic drop_whole;
  logic overflowed;
  logic [MAX_BEAMS-1:0] started;
  logic [MAX_BEAMS-1:0] beam_mask;
  logic [MAX_BEAMS-1:0] later_mask;
  logic beat_write;
  logic beat_overflow;
  logic turn_owes;
  logic [BEAM_W-1:0] owed_beam;
  logic owed_write;
  logic owed_done;
  logic wr_en;
  kdb_beat_t wr_beat;

  always_comb begin
    for (int b = 0; b < MAX_BEAMS; b++) begin
      beam_mask[b]  = b < beams_of(head.beams);
      later_mask[b] = b >= int'(beam_q);
    end
  end

  assign head_valid     = queue_count_q != 0;
  assign head_last_beam = int'(beam_q) >= beams_of(head.beams) - 1;
  assign queue_pop      = head_valid && head_last_beam;
  assign new_line       = head_valid && head.first && beam_q == 0;
  assign drop_whole     = new_line ? owed_q != 0 : whole_drop_q;
  assign overflowed     = new_line ? 1'b0 : overflow_q;
  assign started        = new_line ? '0 : started_q;
  assign beat_overflow  = head_valid && !drop_whole && !overflowed && full;
  assign beat_write     = head_valid && !drop_whole && !overflowed && !full;
  assign turn_owes      = beat_overflow && head.drop;

  // Owed terminations go out lowest beam first, whenever there is room
  always_comb begin
    owed_beam = '0;
    for (int b = MAX_BEAMS - 1; b >= 0; b--) begin
      if (owed_q[b]) begin
        owed_beam = BEAM_W'(b);
      end
    end
  end

  assign owed_write = owed_q != 0 && !full;
  assign owed_done  = owed_write && (owed_q & ~(MAX_BEAMS'(1) << owed_beam)) == 0;
  assign wr_en      = beat_write || owed_write;

  always_comb begin
    if (owed_write) begin
      wr_beat = '{
          q: '0,
          i: '0,
          beam: owed_beam,
          user: {1'b1, owed_first_q[owed_beam]},
          last: 1'b1
      };
    end else begin
      wr_beat = '{
          q: head.data[2*beam_q+1],
          i: head.data[2*beam_q],
          beam: beam_q,
          user: {head.last && head.mark, !started[beam_q]},
          last: head.last
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_q       <= '0;
      owed_q       <= '0;
      owed_first_q <= '0;
      started_q    <= '0;
      whole_drop_q <= 1'b0;
      overflow_q   <= 1'b0;
    end else begin
      if (queue_pop) begin
        beam_q <= '0;
      end else if (head_valid) begin
        beam_q <= beam_q + 1'b1;
      end

      if (head_valid) begin
        whole_drop_q <= drop_whole;
        overflow_q   <= overflowed || beat_overflow;
        started_q    <= started;
        if (beat_write) begin
          started_q[beam_q] <= 1'b1;
        end
      end

      if (owed_write) begin
        owed_q[owed_beam] <= 1'b0;
      end else if (beat_overflow) begin
        owed_q       <= head.last ? beam_mask & later_mask : beam_mask;
        owed_first_q <= ~started;
      end
    end
  end

  // Events
  logic line_done;

  assign line_done = beat_write && head.last && head_last_beam;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o                      <= '0;
      evt_o.flag[FLAG_FIFO_FULL] <= beat_overflow && !turn_owes;
      evt_o.flag[FLAG_LINE_DROP] <= head_valid && new_line && drop_whole;
      evt_o.line_dropped         <= head_valid && new_line && drop_whole;
      evt_o.line_out             <= line_done || owed_done;
      evt_o.line_marked          <= (line_done && head.mark) || owed_done;
    end
  end

  // Single port: a write always wins, reads refill the prefetch in the other cycles.
  // A beat that finds the macro empty goes straight to the prefetch, so the
  // stream latency does not depend on how many beats follow it.
  logic [ADDR_W-1:0] wr_ptr_q;
  logic [ADDR_W-1:0] rd_ptr_q;
  logic bypass;
  logic ram_wr;
  logic rd_en;
  logic rd_pending_q;
  logic bypass_q;
  kdb_beat_t bypass_beat_q;
  logic [PREFETCH_W:0] pf_count_q;
  logic [PREFETCH_W:0] pf_claimed;
  logic [PREFETCH_W-1:0] pf_rd_q;
  logic [PREFETCH_W-1:0] pf_wr_q;
  kdb_beat_t [PREFETCH-1:0] pf_q;
  logic [BEAT_W-1:0] ram_rdata;
  logic fill;
  logic pop;
  kdb_beat_t out_beat;

  assign pf_claimed = pf_count_q + rd_pending_q + bypass_q;
  assign bypass = wr_en && count_q == 0 && !rd_pending_q
      && pf_claimed < (PREFETCH_W + 1)'(PREFETCH);
  assign ram_wr = wr_en && !bypass;
  assign rd_en = !wr_en && count_q != 0 && pf_claimed < (PREFETCH_W + 1)'(PREFETCH);
  assign fill = rd_pending_q || bypass_q;

  kdb_ram_sp #(
      .WORDS(DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_wr || rd_en),
      .we   (ram_wr),
      .addr (ram_wr ? wr_ptr_q : rd_ptr_q),
      .wdata(wr_beat),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      rd_pending_q <= 1'b0;
      bypass_q     <= 1'b0;
      pf_count_q   <= '0;
      pf_rd_q      <= '0;
      pf_wr_q      <= '0;
    end else begin
      count_q      <= count_q + ram_wr - rd_en;
      rd_pending_q <= rd_en;
      bypass_q     <= bypass;
      if (ram_wr) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (fill) begin
        pf_wr_q <= pf_wr_q + 1'b1;
      end
      if (pop) begin
        pf_rd_q <= pf_rd_q + 1'b1;
      end
      pf_count_q <= pf_count_q + fill - pop;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      bypass_beat_q <= wr_beat;
    end
    if (fill) begin
      pf_q[pf_wr_q] <= rd_pending_q ? ram_rdata : bypass_beat_q;
    end
  end

  // Stream
  assign out_beat      = pf_q[pf_rd_q];
  assign m_axis_tvalid = enable_i && pf_count_q != 0;
  assign m_axis_tdata  = {out_beat.q, out_beat.i};
  assign m_axis_tid    = out_beat.beam;
  assign m_axis_tuser  = out_beat.user;
  assign m_axis_tlast  = out_beat.last;
  assign pop           = m_axis_tvalid && m_axis_tready;

`ifndef SYNTHESIS
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("tvalid dropped before tready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tid, m_axis_tuser, m_axis_tlast}
  ))
  else $error("stream payload changed while stalled");

  a_count_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count_q <= COUNT_W'(DEPTH))
  else $error("FIFO count out of range");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ram_wr |-> !full)
  else $error("FIFO written while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_en |-> count_q != 0)
  else $error("FIFO read while empty");

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fill |-> pf_count_q < (PREFETCH_W + 1)'(PREFETCH) || pop)
  else $error("prefetch overflow");

  a_fill_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(rd_pending_q && bypass_q))
  else $error("prefetch filled from the macro and the bypass at once");

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_i |-> queue_count_q < 2'(QUEUE_DEPTH) || queue_pop)
  else $error("writer queue overflow");

  a_owed_only_when_dropping :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      head_valid && owed_q != 0 |-> drop_whole || overflowed)
  else $error("a beat or a dropped line's termination was offered while terminations were owed");

  a_owed_from_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) owed_q == 0 && !(head_valid && full) |=> owed_q == 0)
  else $error("terminations owed although nothing met a full FIFO");

  a_line_drop_owed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) evt_o.flag[FLAG_LINE_DROP] |-> $past(owed_q != 0))
  else $error("line dropped whole with no termination owed");

  a_fifo_full_beat :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_o.flag[FLAG_FIFO_FULL] |-> $past(full && head_valid && !head.drop))
  else $error("fifo_full without a line beat that met a full FIFO");

  a_single_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(beat_write && owed_write))
  else $error("two FIFO writes in one cycle");

  // One tlast per beam per line on the stream
  logic [MAX_BEAMS-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (pop) begin
      open_q[m_axis_tid] <= !m_axis_tlast;
    end
  end

  a_line_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      pop |-> m_axis_tuser[0] == !open_q[m_axis_tid])
  else $error("beam line started twice or continued without a start");

  a_mark_on_last :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pop && m_axis_tuser[1] |-> m_axis_tlast)
  else $error("mark on a beat that is not the last");
`endif

endmodule
