// Transmit sequencer formal harness

module kdb_tx_seq_fv
  import kdb_tx_pkg::*;
#(
    parameter int PART = 0
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                sync_master,
    input logic                                                fault,
    input kdb_tx_ctrl_t                                        ctrl,
    input kdb_tx_desc_t                                        fetched_desc,
    input kdb_tx_calc_rsp_t                                    calc_rsp,
    input logic             [KDB_TX_CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len,
    input kdb_tx_fire_status_t                                 fire_status,
    input logic             [SYNC_W-1:0]                       sync_in,
    input logic                                                ready_in,
    input logic                                                halt_in
);

  localparam int SINCE_W = PRI_W + 1;

  // Reset at the first cycle, straps held from then on
  logic init_q = 1'b1;
  logic sync_master_q;

  always_ff @(posedge clk) begin
    init_q        <= 1'b0;
    sync_master_q <= sync_master;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (sync_master == sync_master_q);
    end
  end

  // Unit under proof
  kdb_tx_seq_status_t  status;
  kdb_tx_evt_t         evt;
  kdb_tx_fetch_req_t   fetch_req;
  kdb_tx_fetch_rsp_t   fetch_rsp;
  kdb_tx_calc_req_t    calc_req;
  kdb_tx_fire_ctrl_t   fire_ctrl;
  logic [SYNC_W-1:0]   sync_out;
  logic                ready_out;
  logic                halt_out;
  logic                line_trigger;
  logic [EVENT_W-1:0]  line_event;

  kdb_tx_sequencer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sync_master   (sync_master),
      .fault_i       (fault),
      .ctrl_i        (ctrl),
      .status_o      (status),
      .evt_o         (evt),
      .fetch_req_o   (fetch_req),
      .fetch_rsp_i   (fetch_rsp),
      .calc_req_o    (calc_req),
      .calc_rsp_i    (calc_rsp),
      .wave_len_i    (wave_len),
      .fire_ctrl_o   (fire_ctrl),
      .fire_status_i (fire_status),
      .sync_o        (sync_out),
      .sync_i        (sync_in),
      .ready_o       (ready_out),
      .ready_i       (ready_in),
      .halt_o        (halt_out),
      .halt_i        (halt_in),
      .line_trigger_o(line_trigger),
      .line_event_o  (line_event)
  );

  // Answer each fetch in the next cycle, as the register file does
  logic fetch_answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_answer_q <= 1'b0;
    end else begin
      fetch_answer_q <= fetch_req.valid;
    end
  end

  assign fetch_rsp = '{valid: fetch_answer_q, desc: fetched_desc};

  // Track fetches, the PRI of each answer and the spacing of the starts
  logic               outstanding_q;
  logic [  PRI_W-1:0] answered_pri_q;
  logic [  PRI_W-1:0] started_pri_q;
  logic [SINCE_W-1:0] since_q;
  logic               started_q;
  kdb_tx_sync_t       sync_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q  <= 1'b0;
      answered_pri_q <= '0;
      started_pri_q  <= '0;
      since_q        <= '0;
      started_q      <= 1'b0;
      sync_in_q      <= '0;
    end else begin
      sync_in_q <= kdb_tx_sync_t'(sync_in);
      if (fetch_req.valid) begin
        outstanding_q <= 1'b1;
      end else if (fetch_rsp.valid) begin
        outstanding_q <= 1'b0;
      end
      if (fetch_rsp.valid) begin
        answered_pri_q <= fetched_desc.pri;
      end
      if (fire_ctrl.start) begin
        started_pri_q <= answered_pri_q;
        since_q       <= SINCE_W'(1);
        started_q     <= 1'b1;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (!status.running) begin
        started_q <= 1'b0;
      end
    end
  end

  // Start words on the master's own link, and a descriptor whose delays may start
  logic               sent_start;
  logic               word_start;
  logic               desc_settled;
  logic [SINCE_W-1:0] pri_wide;
  logic               pri_legal;
  logic [SINCE_W-1:0] timer_end;

  assign sent_start = kdb_tx_sync_t'(sync_out).command == SYNC_START;
  assign word_start = u_dut.word_q.command == SYNC_START;
  assign desc_settled = u_dut.desc_q.pri >= PRI_W'(PRI_MIN) && u_dut.desc_q.pri == answered_pri_q
      && !fetch_req.valid && !fetch_answer_q;
  assign pri_wide = SINCE_W'(started_pri_q);
  assign pri_legal = started_pri_q >= PRI_W'(PRI_MIN);
  assign timer_end = since_q + SINCE_W'(u_dut.timer_q);

  // Properties, the spacing (part 1) apart from the start and fetch rules (part 2)
  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      if (PART != 2) begin
        a_master_spacing :
        assert (!(fire_ctrl.start && started_q && sync_master) || since_q == SINCE_W'(started_pri_q));

        // Tie the PRI timer and the start words to the cycles since the last start
        i_idle_fresh : assert (!(u_dut.was_idle_q && started_q));
        i_armed_fresh : assert (!(u_dut.armed && started_q));
        i_timer_active : assert (!u_dut.timer_run_q || (u_dut.active && started_q && sync_master));
        if (sync_master) begin
          i_armed_quiet : assert (!u_dut.armed || (sync_out == '0 && !word_start));
          i_first_quiet :
          assert (!u_dut.first_wait_q
              || (!started_q && !u_dut.timer_run_q && !sent_start && !word_start));
          i_sent_quiet :
          assert (!sent_start || (!u_dut.timer_run_q && !u_dut.first_wait_q && !word_start));
          i_word_quiet : assert (!word_start || (!u_dut.timer_run_q && !u_dut.first_wait_q));
          i_fetch_gap : assert (!(fetch_req.valid && fetch_answer_q));
          i_calc_start_desc : assert (!u_dut.calc_start_q || desc_settled);
          i_calc_pending_desc : assert (!u_dut.calc_pending_q || desc_settled);
          i_ready_desc : assert (!u_dut.delays_ready_q || desc_settled);
          i_timer :
          assert (!u_dut.timer_run_q || (pri_legal && since_q <= pri_wide - SINCE_W'(2)
              && timer_end == pri_wide - SINCE_W'(2)));
          i_sent_since :
          assert (!(sent_start && started_q) || (pri_legal && since_q == pri_wide - SINCE_W'(1)));
          i_word_since : assert (!(word_start && started_q) || (pri_legal && since_q == pri_wide));
        end
      end
      if (PART != 1) begin
        i_halted_idle : assert (!u_dut.halted_q || u_dut.idle);
        i_halt_out_idle : assert (!halt_out || u_dut.idle);
        i_clamp_idle : assert (!u_dut.clamp_q || u_dut.idle);
        i_slave_word : assert (sync_master || u_dut.word_q == sync_in_q);
        i_outstanding : assert (outstanding_q == fetch_answer_q);
        a_start_not_halted :
        assert (!fire_ctrl.start || (!fire_ctrl.clamp && !halt_out && !evt.halt));
        a_slave_on_word :
        assert (!fire_ctrl.start || sync_master || sync_in_q.command == SYNC_START);
        a_fetch_answered : assert (!fetch_req.valid || !outstanding_q);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      c_master_start : cover (fire_ctrl.start && sync_master);
      c_slave_start : cover (fire_ctrl.start && !sync_master);
      c_second_fetch : cover (fetch_req.valid && started_q);
      c_halt_running : cover (evt.halt && status.running);
    end
  end

endmodule
