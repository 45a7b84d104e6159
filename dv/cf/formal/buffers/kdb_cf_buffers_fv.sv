// Ensemble buffer formal harness

module kdb_cf_buffers_fv
  import kdb_cf_pkg::*;
#(
    parameter int CAPACITY    = 64,
    parameter int MACRO_WORDS = 32,
    parameter int LANES       = 2,
    parameter int FIFO_DEPTH  = 4,
    parameter int HOLD_MAX    = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               run_i,
    input logic               page_i,
    input logic               tvalid_i,
    input logic [ BEAT_W-1:0] tdata_i,
    input logic [  TID_W-1:0] tid_i,
    input logic [TUSER_W-1:0] tuser_i,
    input logic               tlast_i,
    input logic               credit_return_i
);

  localparam kdb_cf_cfg_t CFG = '{
      capacity: CAPACITY,
      macro_words: MACRO_WORDS,
      lanes: LANES,
      fifo_depth: FIFO_DEPTH
  };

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

  // Ensemble shape and hold-off, free constants within the register checks
  kdb_cf_settings_t shape_q;
  kdb_cf_settings_t settings;

  always_ff @(posedge clk) begin
    shape_q <= shape_q;
  end

  always_comb begin
    assume (shape_q.ens.rounds >= N_W'(ROUNDS_MIN) && shape_q.ens.rounds <= N_W'(ROUNDS_MAX));
    assume (shape_q.ens.rows >= N_W'(ROUNDS_MIN) && shape_q.ens.rows <= shape_q.ens.rounds);
    assume (int'(shape_q.ens.rows) <= LANES);
    assume (shape_q.ens.lines >= L_W'(1) && shape_q.ens.lines <= L_W'(LINES_MAX));
    assume (shape_q.ens.beams >= B_W'(1) && shape_q.ens.beams <= B_W'(BEAMS_MAX));
    assume (shape_q.ens.gates >= D_W'(GATES_MIN) && shape_q.ens.gates <= D_W'(GATES_MAX));
    assume (shape_q.ens.window >= W_W'(1) && shape_q.ens.window <= W_W'(WINDOW_MAX));
    assume (32'(shape_q.ens.rounds) * 32'(shape_q.ens.lines) * 32'(shape_q.ens.beams)
        * 32'(shape_q.ens.gates) <= CAPACITY);
    assume (int'(shape_q.hold) <= HOLD_MAX);
  end

  always_comb begin
    settings          = shape_q;
    settings.run      = run_i;
    settings.ens.page = page_i;
  end

  // Input stream holds a beat until it is taken
  logic                          tready;
  logic                          stalled_q;
  logic [BEAT_W+TID_W+TUSER_W:0] stalled_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= tvalid_i && !tready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_beat_q <= {tdata_i, tid_i, tuser_i, tlast_i};
  end

  always_comb begin
    if (rst_n && stalled_q) begin
      assume (tvalid_i && {tdata_i, tid_i, tuser_i, tlast_i} == stalled_beat_q);
    end
  end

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
      .s_axis_tvalid(tvalid_i),
      .s_axis_tready(tready),
      .s_axis_tdata (tdata_i),
      .s_axis_tid   (tid_i),
      .s_axis_tuser (tuser_i),
      .s_axis_tlast (tlast_i),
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
      .credit_return_i(credit_return_i),
      .beat_valid_o   (beat_valid),
      .beat_first_o   (beat_first),
      .beat_last_o    (beat_last),
      .beat_round_o   (beat_round),
      .beat_page_o    (beat_page),
      .beat_tag_o     (beat_tag),
      .active_o       (active)
  );

  // Credits come back only for gates the reader started
  always_comb begin
    if (rst_n && credit_return_i) begin
      assume (int'(u_reader.credits_q) < FIFO_DEPTH);
    end
  end

  // Buffer taken by the reader
  logic held_q;
  logic held_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= 1'b0;
      held_buffer_q <= 1'b0;
    end else begin
      if (read_ctl.release_buffer) begin
        held_q <= 1'b0;
      end
      if (read_ctl.take) begin
        held_q        <= 1'b1;
        held_buffer_q <= full.buffer;
      end
    end
  end

  // Buffer states one cycle back
  kdb_cf_buf_state_e [BUFFERS-1:0] state;
  kdb_cf_buf_state_e [BUFFERS-1:0] state_q;
  logic                            past_q;
  logic                            take_q;
  logic                            take_buffer_q;
  logic                            release_q;
  logic                            offered_q;
  kdb_cf_full_t                    full_q;

  assign state = status.buffer_state;

  always_ff @(posedge clk) begin
    past_q        <= rst_n && !init_q;
    state_q       <= state;
    take_q        <= read_ctl.take;
    take_buffer_q <= full.buffer;
    release_q     <= read_ctl.release_buffer;
    offered_q     <= full.valid && !read_ctl.take;
    full_q        <= full;
  end

  // A buffer is never written and read in one cycle
  always_comb begin
    if (rst_n && !init_q) begin
      a_no_clash : assert (!(wr.we && rd_req.re && wr.buffer == rd_req.buffer));
    end
  end

  // Reads go to the taken buffer, and the offer is what the reader proof assumes
  always_comb begin
    if (rst_n && !init_q) begin
      a_read_held : assert (!rd_req.re || (held_q && rd_req.buffer == held_buffer_q));
      a_take_one : assert (!read_ctl.take || !held_q);
      a_offer_not_held : assert (!(full.valid && held_q && full.buffer == held_buffer_q));
    end
  end

  // A full buffer is never lost or overwritten
  always_comb begin
    if (rst_n && !init_q) begin
      a_write_owned :
      assert (!wr.we || (state[wr.buffer] != BUF_FULL
          && state[wr.buffer] != BUF_READING && !(held_q && held_buffer_q == wr.buffer)));
      a_offered : assert (full.valid == (state[0] == BUF_FULL || state[1] == BUF_FULL));
      a_offered_full : assert (!full.valid || state[full.buffer] == BUF_FULL);
      a_take_full : assert (!read_ctl.take || full.valid);
      a_reading_held0 : assert ((state[0] == BUF_READING) == (held_q && !held_buffer_q));
      a_reading_held1 : assert ((state[1] == BUF_READING) == (held_q && held_buffer_q));
    end
  end

  always_comb begin
    if (rst_n && !init_q && past_q) begin
      a_full_taken0 :
      assert (!(state_q[0] == BUF_FULL && state[0] != BUF_FULL)
          || (take_q && !take_buffer_q && state[0] == BUF_READING));
      a_full_taken1 :
      assert (!(state_q[1] == BUF_FULL && state[1] != BUF_FULL)
          || (take_q && take_buffer_q && state[1] == BUF_READING));
      a_offer_stable : assert (!offered_q || full == full_q);
      a_released_free :
      assert (!release_q || state[held_buffer_q] == BUF_FREE
          || state[held_buffer_q] == BUF_FILLING);
    end
  end

  // Tie the ingest's ensemble, the pending buffer updates and the reader to the buffer states
  logic              storing;
  kdb_cf_buf_state_e own_state;

  assign storing   = u_ingest.ens_open_q && u_ingest.storing_q;
  assign own_state = state[u_ingest.buffer_q];

  always_comb begin
    if (rst_n && !init_q) begin
      i_open_run : assert (!u_ingest.ens_open_q || u_ingest.mode_q == 2'd2);
      i_fill_open : assert (u_ingest.fill_q == '0 || u_ingest.ens_open_q);
      i_hold_run :
      assert (!u_ingest.holding_q || (u_ingest.mode_q == 2'd2 && !u_ingest.ens_open_q));
      i_storing :
      assert (!storing || (u_ingest.buf_start_q
          ? (u_ingest.buf_start_buffer_q == u_ingest.buffer_q && own_state == BUF_FREE)
          : (own_state == BUF_FILLING && u_ingest.u_buffers.filling_q == u_ingest.buffer_q)));
      i_one_filling : assert (!(state[0] == BUF_FILLING && state[1] == BUF_FILLING));
      i_filling :
      assert (storing || (state[0] != BUF_FILLING && state[1] != BUF_FILLING)
          || u_ingest.buf_complete_q || u_ingest.buf_abort_q);
      i_pending :
      assert (!(u_ingest.buf_complete_q || u_ingest.buf_abort_q)
          || (state[u_ingest.u_buffers.filling_q] == BUF_FILLING && !u_ingest.buf_start_q
          && !(u_ingest.buf_complete_q && u_ingest.buf_abort_q)));
      i_pending_start :
      assert (!u_ingest.buf_start_q || (storing
          && state[u_ingest.buf_start_buffer_q] == BUF_FREE
          && state[!u_ingest.buf_start_buffer_q] != BUF_FILLING));
      i_write :
      assert (!wr.we || (wr.buffer == u_ingest.buffer_q && (storing || u_ingest.buf_complete_q)));
      i_reading :
      assert (!held_q || (u_ingest.u_buffers.reading_q == held_buffer_q
          && u_reader.buffer_q == held_buffer_q));
      i_reader : assert (held_q == (u_reader.active_q && !u_reader.done_q));
      i_done : assert (!u_reader.done_q || u_reader.active_q);
      i_offer :
      assert (!(state[0] == BUF_FULL && state[1] == BUF_FULL)
          || state[u_ingest.u_buffers.offer_q] == BUF_FULL);
    end
  end

  // Reach the handover cases
  always_comb begin
    if (rst_n && !init_q) begin
      c_take : cover (read_ctl.take);
      c_write_while_reading : cover (wr.we && rd_req.re);
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{rd_rsp, beat_valid, beat_first, beat_last, beat_round, beat_page,
      beat_tag, active, ingest_page, events, status};

endmodule
