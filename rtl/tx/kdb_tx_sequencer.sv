// Transmit event sequencer

module kdb_tx_sequencer
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG           = KDB_TX_CFG,
    parameter type         ctrl_t        = kdb_tx_ctrl_t,
    parameter type         status_t      = kdb_tx_seq_status_t,
    parameter type         evt_t         = kdb_tx_evt_t,
    parameter type         fetch_req_t   = kdb_tx_fetch_req_t,
    parameter type         fetch_rsp_t   = kdb_tx_fetch_rsp_t,
    parameter type         calc_req_t    = kdb_tx_calc_req_t,
    parameter type         calc_rsp_t    = kdb_tx_calc_rsp_t,
    parameter type         fire_ctrl_t   = kdb_tx_fire_ctrl_t,
    parameter type         fire_status_t = kdb_tx_fire_status_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             sync_master,
    input  logic                                             fault_i,
    input  ctrl_t                                            ctrl_i,
    output status_t                                          status_o,
    output evt_t                                             evt_o,
    output fetch_req_t                                       fetch_req_o,
    input  fetch_rsp_t                                       fetch_rsp_i,
    output calc_req_t                                        calc_req_o,
    input  calc_rsp_t                                        calc_rsp_i,
    input  logic         [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len_i,
    output fire_ctrl_t                                       fire_ctrl_o,
    input  fire_status_t                                     fire_status_i,
    output logic         [       SYNC_W-1:0]                 sync_o,
    input  logic         [       SYNC_W-1:0]                 sync_i,
    output logic                                             ready_o,
    input  logic                                             ready_i,
    output logic                                             halt_o,
    input  logic                                             halt_i,
    output logic                                             line_trigger_o,
    output logic         [      EVENT_W-1:0]                 line_event_o
);

  // The decision of a start word comes two cycles before the internal start,
  // and the PRI timer is loaded in the start cycle and decides at zero
  localparam int DECIDE_LEAD = SYNC_LATENCY - FIRE_LATENCY + 1;
  localparam int TIMER_BIAS = DECIDE_LEAD + 1;
  localparam int NEED_W = WAVE_LEN_W + 1;

  typedef enum logic [1:0] {
    STATE_IDLE     = 2'd0,
    STATE_ARMED    = 2'd1,
    STATE_ACTIVE   = 2'd2,
    STATE_STOPPING = 2'd3
  } state_e;

  typedef logic [EVENT_W-1:0] index_t;
  typedef logic [PAGE_W-1:0] page_t;

  state_e state_q;
  state_e state_d;
  logic   idle;
  logic   armed;
  logic   active;
  logic   stopping;

  assign idle     = state_q == STATE_IDLE;
  assign armed    = state_q == STATE_ARMED;
  assign active   = state_q == STATE_ACTIVE;
  assign stopping = state_q == STATE_STOPPING;

  logic         delays_ready_q;
  logic         delays_ready_d;
  logic         halted_q;
  logic         halt;
  logic         take_prepare;
  logic         take_start;
  logic         take_stop;
  logic         stop_end;

  // Judge the word on the link against the state of its cycle
  // The master registers its own sync_o like a slave registers sync_in, so
  // every instance acts on a word in the same cycle.
  kdb_tx_sync_t word_in;
  logic         word_ok_in;
  logic         word_taken_in;

  assign word_in = sync_master ? kdb_tx_sync_t'(sync_o) : kdb_tx_sync_t'(sync_i);

  always_comb begin
    unique case (word_in.command)
      SYNC_PREPARE: word_ok_in = sync_master ? active : armed && ctrl_i.run && !take_prepare;
      SYNC_START:   word_ok_in = active && delays_ready_q;
      SYNC_STOP:    word_ok_in = active;
      default:      word_ok_in = 1'b0;
    endcase
  end

  assign word_taken_in = word_ok_in && !halt;

  // Register the word, its verdict and halt_in while active or stopping
  kdb_tx_sync_t word_q;
  logic         word_ok_q;
  logic         halt_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q    <= '0;
      word_ok_q <= 1'b0;
      halt_in_q <= 1'b0;
    end else begin
      word_q    <= word_in;
      word_ok_q <= word_ok_in;
      halt_in_q <= halt_i && (active || stopping);
    end
  end

  logic word_prepare;
  logic word_start;
  logic word_stop;
  logic word_present;

  assign word_prepare = word_q.command == SYNC_PREPARE;
  assign word_start = word_q.command == SYNC_START;
  assign word_stop = word_q.command == SYNC_STOP;
  assign word_present = word_q != '0;

  // Act on an accepted word in the next cycle
  assign take_prepare = word_prepare && word_ok_q && !halt && (sync_master ? active : armed && ctrl_i.run);
  assign take_start = word_start && word_ok_q && active && !halt;
  assign take_stop = word_stop && word_ok_q && active && !halt;

  // Fetch and range check
  logic         fetch_pending_q;
  logic         fetch_back;
  logic         calc_start_q;
  logic         range_bad;
  logic         range_bad_q;
  logic         range_checked_q;
  kdb_tx_desc_t desc_q;
  kdb_tx_desc_t fetched;

  assign fetched = fetch_rsp_i.desc;
  assign fetch_back = fetch_rsp_i.valid && fetch_pending_q;
  assign range_bad = fetched.mode == MODE_RESERVED2
      || fetched.mode == MODE_RESERVED3
      || fetched.pri < PRI_W'(PRI_MIN)
      || fetched.trigger_offset >= fetched.pri
      || fetched.first_element > fetched.last_element;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_o     <= '0;
      fetch_pending_q <= 1'b0;
      calc_start_q    <= 1'b0;
      range_bad_q     <= 1'b0;
      range_checked_q <= 1'b0;
    end else begin
      fetch_req_o.valid <= take_prepare || take_start;
      if (take_prepare || take_start) begin
        fetch_req_o.page  <= word_q.page;
        fetch_req_o.index <= word_q.index;
      end
      if (halt || take_prepare || take_start) begin
        fetch_pending_q <= take_prepare || take_start;
      end else if (fetch_back) begin
        fetch_pending_q <= 1'b0;
      end
      calc_start_q    <= fetch_back && !range_bad && !halt;
      range_bad_q     <= range_bad;
      range_checked_q <= fetch_back && !halt;
    end
  end

  // Hold the fetched descriptor, data only
  always_ff @(posedge clk) begin
    if (fetch_back) begin
      desc_q <= fetched;
    end
  end

  always_comb begin
    calc_req_o       = '0;
    calc_req_o.valid = calc_start_q;
    calc_req_o.desc  = desc_q;
  end

  // Overrun check when the delays are done
  logic                  calc_pending_q;
  logic                  calc_done;
  logic [WAVE_LEN_W-1:0] wave_len;
  logic [    NEED_W-1:0] need;
  logic                  drives;
  logic                  overrun;
  logic                  overrun_bad_q;

  assign calc_done = calc_rsp_i.done && calc_pending_q;
  assign wave_len = wave_len_i[desc_q.waveform];
  assign need = NEED_W'(calc_rsp_i.largest) + NEED_W'(wave_len);
  assign drives = calc_rsp_i.any_enabled && wave_len != '0;
  assign overrun = drives && PRI_W'(need) > desc_q.pri;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_pending_q <= 1'b0;
      overrun_bad_q  <= 1'b0;
    end else begin
      if (halt || take_prepare || take_start) begin
        calc_pending_q <= 1'b0;
      end else if (calc_start_q) begin
        calc_pending_q <= 1'b1;
      end else if (calc_done) begin
        calc_pending_q <= 1'b0;
      end
      overrun_bad_q <= calc_done && !halt && overrun;
    end
  end

  // Halt causes, the flag bit of each
  // A halted slave ignores words until CTRL.run is next set, because the master
  // can still have a word on the link when the slave halts. halted_q in the
  // cycle after a word is the halted state of the word's own cycle. A RUN clear
  // that meets a prepare word on an armed slave, in the word's cycle or the
  // next, refuses the word, so the slave halts and the master cannot wait for
  // it for ever.
  logic [HALT_CAUSES-1:0] cause;
  logic                   halt_in_cut;

  always_comb begin
    cause = '0;
    cause[FLAG_RANGE] = range_checked_q && range_bad_q && !idle;
    cause[FLAG_OVERRUN] = overrun_bad_q && active;
    cause[FLAG_BUSY] = fire_status_i.busy_error && !idle;
    cause[FLAG_HV_FAULT] = fault_i && !idle;
    cause[FLAG_HALT_IN] = halt_in_q && !idle;
    cause[FLAG_SYNC] = !sync_master && word_present && !halted_q
        && (!word_ok_q || (word_prepare && !ctrl_i.run));
    cause[FLAG_ABORT] = (ctrl_i.abort_request && !idle) || (!sync_master && active && !ctrl_i.run);
  end

  assign halt = cause != '0;
  assign halt_in_cut = halt_in_q;

  // Lowest cause wins
  logic [CAUSE_W-1:0] cause_low;

  always_comb begin
    cause_low = '0;
    for (int bit_index = HALT_CAUSES - 1; bit_index >= 0; bit_index--) begin
      if (cause[bit_index]) begin
        cause_low = CAUSE_W'(bit_index);
      end
    end
  end

  // Master event choice
  logic launch;
  logic decide;
  logic first_wait_q;
  logic timer_run_q;
  logic [PRI_W-1:0] timer_q;
  logic [PRI_W-1:0] timer_load_q;
  logic [REPEAT_W-1:0] repeat_count_q;
  logic prep_frame_q;
  logic [FRAMES_W-1:0] frames_limit_q;
  logic [FRAMES_W-1:0] frames_count_q;
  logic flip_pending_q;
  logic flip_now;
  logic repeat_more;
  logic frame_next;
  logic frames_done;
  logic stop_now;
  page_t page_q;
  page_t prep_page_q;
  index_t prep_index_q;
  index_t next_index;
  page_t next_page;

  assign launch = sync_master && armed && ctrl_i.run && ready_i && !halt_i && !halt;
  assign decide = sync_master && active && !halt
      && ((first_wait_q && delays_ready_q && ready_i && !halt_i)
      || (timer_run_q && timer_q == '0));

  assign flip_now = flip_pending_q || ctrl_i.flip;
  assign repeat_more = repeat_count_q != desc_q.repeats;
  assign frame_next = !repeat_more && desc_q.last_in_frame;
  assign frames_done = frames_limit_q != '0 && frames_count_q == frames_limit_q;
  assign stop_now = prep_frame_q && !first_wait_q && (!ctrl_i.run || frames_done);

  always_comb begin
    next_page = prep_page_q;
    if (repeat_more) begin
      next_index = prep_index_q;
    end else if (desc_q.last_in_frame) begin
      next_index = ctrl_i.frame_first;
      next_page  = flip_now ? ~prep_page_q : prep_page_q;
    end else begin
      next_index = prep_index_q + 1'b1;
    end
  end

  // Drive the sync word
  kdb_tx_sync_t word_out;

  always_comb begin
    word_out = '0;
    if (launch) begin
      word_out.command = SYNC_PREPARE;
      word_out.page    = page_q;
      word_out.index   = ctrl_i.frame_first;
    end else if (decide && stop_now) begin
      word_out.command = SYNC_STOP;
    end else if (decide) begin
      word_out.command = SYNC_START;
      word_out.frame   = prep_frame_q;
      word_out.page    = next_page;
      word_out.index   = next_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_o <= '0;
    end else begin
      sync_o <= word_out;
    end
  end

  // Walk repeats, frames and the flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait_q   <= 1'b0;
      repeat_count_q <= '0;
      prep_frame_q   <= 1'b0;
      frames_limit_q <= '0;
      frames_count_q <= '0;
      flip_pending_q <= 1'b0;
    end else begin
      if (launch) begin
        first_wait_q   <= 1'b1;
        repeat_count_q <= '0;
        prep_frame_q   <= 1'b1;
        frames_limit_q <= ctrl_i.frames;
        frames_count_q <= '0;
      end else if (decide) begin
        first_wait_q <= 1'b0;
        if (!stop_now) begin
          repeat_count_q <= repeat_more ? repeat_count_q + 1'b1 : '0;
          prep_frame_q   <= frame_next;
          frames_count_q <= frames_count_q + FRAMES_W'(prep_frame_q);
        end
      end
      if (halt || state_d == STATE_IDLE) begin
        first_wait_q   <= 1'b0;
        flip_pending_q <= 1'b0;
      end else if (decide && !stop_now && frame_next) begin
        flip_pending_q <= 1'b0;
      end else if (ctrl_i.flip && sync_master) begin
        flip_pending_q <= 1'b1;
      end
    end
  end

  // Count the PRI from the internal start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_run_q  <= 1'b0;
      timer_q      <= '0;
      timer_load_q <= '0;
    end else begin
      timer_load_q <= desc_q.pri - PRI_W'(TIMER_BIAS);
      if (halt || decide) begin
        timer_run_q <= 1'b0;
      end else if (take_start && sync_master) begin
        timer_run_q <= 1'b1;
        timer_q     <= timer_load_q;
      end else if (timer_run_q && timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

  // Instance state
  logic run_accept;
  logic was_idle_q;

  // Only a run write judged while idle arms the instance
  assign run_accept = ctrl_i.run_set && idle && was_idle_q && !halt;
  assign stop_end   = (stopping || take_stop) && fire_status_i.idle && !halt;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      STATE_IDLE: begin
        if (run_accept) begin
          state_d = STATE_ARMED;
        end
      end
      STATE_ARMED: begin
        if (!ctrl_i.run) begin
          state_d = STATE_IDLE;
        end else if (launch || take_prepare) begin
          state_d = STATE_ACTIVE;
        end
      end
      STATE_ACTIVE: begin
        if (stop_end) begin
          state_d = STATE_IDLE;
        end else if (take_stop) begin
          state_d = STATE_STOPPING;
        end
      end
      default: begin
        if (stop_end) begin
          state_d = STATE_IDLE;
        end
      end
    endcase
    if (halt) begin
      state_d = STATE_IDLE;
    end
  end

  always_comb begin
    delays_ready_d = delays_ready_q;
    if (calc_done && !overrun) begin
      delays_ready_d = 1'b1;
    end
    if (word_taken_in || take_prepare || take_start || halt || state_d != STATE_ACTIVE) begin
      delays_ready_d = 1'b0;
    end
  end

  // Track the prepared and the started event
  logic   prep_valid_q;
  logic   started_valid_q;
  page_t  started_page_q;
  index_t started_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      was_idle_q      <= 1'b1;
      delays_ready_q  <= 1'b0;
      ready_o         <= 1'b0;
      page_q          <= '0;
      prep_valid_q    <= 1'b0;
      prep_page_q     <= '0;
      prep_index_q    <= '0;
      started_valid_q <= 1'b0;
      started_page_q  <= '0;
      started_index_q <= '0;
    end else begin
      state_q <= state_d;
      was_idle_q <= idle;
      delays_ready_q <= delays_ready_d;
      ready_o        <= !word_taken_in && (state_d == STATE_ARMED
          || (state_d == STATE_ACTIVE && delays_ready_q && !take_prepare && !take_start));

      // Page in use, from the cycle after the word on the link
      if (idle) begin
        page_q <= ctrl_i.page;
      end else if ((armed || active)
          && (word_in.command == SYNC_PREPARE || word_in.command == SYNC_START)) begin
        page_q <= word_in.page;
      end

      if (take_prepare || take_start) begin
        prep_valid_q <= 1'b1;
        prep_page_q  <= word_q.page;
        prep_index_q <= word_q.index;
      end
      if (take_start) begin
        started_valid_q <= 1'b1;
        started_page_q  <= prep_page_q;
        started_index_q <= prep_index_q;
      end
      if (state_d == STATE_IDLE || take_stop) begin
        prep_valid_q <= 1'b0;
      end
      if (run_accept) begin
        prep_valid_q    <= 1'b0;
        started_valid_q <= 1'b0;
      end
    end
  end

  // Halt output, clamp and the line of halted state
  logic halted_d;
  logic halt_d1_q;
  logic clamp_q;

  assign halted_d = halt || (halted_q && !run_accept);

  // A halt of its own clamps two cycles later, a halt from halt_in at once,
  // so both line up with the instance that halted first. halt_in seen while
  // active or stopping clamps even when the instance halts for its own cause
  // in that cycle, because it no longer halts again through halt_in.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q  <= 1'b0;
      halt_o    <= 1'b1;
      halt_d1_q <= 1'b0;
      clamp_q   <= 1'b0;
    end else begin
      halted_q  <= halted_d;
      halt_o    <= halted_d;
      halt_d1_q <= halt;
      clamp_q   <= !run_accept && (clamp_q || halt_d1_q || halt_in_cut);
    end
  end

  always_comb begin
    fire_ctrl_o          = '0;
    fire_ctrl_o.start    = take_start;
    fire_ctrl_o.waveform = desc_q.waveform;
    fire_ctrl_o.clamp    = clamp_q || halt_in_cut;
  end

  // Line trigger at its offset
  logic   [OFFSET_W-1:0] trigger_count_q;
  logic                  trigger_pending_q;
  index_t                trigger_index_q;
  logic                  trigger_due_q;
  index_t                trigger_due_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_count_q     <= '0;
      trigger_pending_q   <= 1'b0;
      trigger_index_q     <= '0;
      trigger_due_q       <= 1'b0;
      trigger_due_index_q <= '0;
      line_trigger_o      <= 1'b0;
      line_event_o        <= '0;
    end else begin
      trigger_due_q       <= trigger_pending_q && trigger_count_q == '0;
      trigger_due_index_q <= trigger_index_q;
      if (take_start) begin
        trigger_count_q   <= desc_q.trigger_offset;
        trigger_pending_q <= desc_q.trigger_enable;
        trigger_index_q   <= prep_index_q;
      end else if (halt) begin
        trigger_pending_q <= 1'b0;
      end else if (trigger_pending_q) begin
        if (trigger_count_q == '0) begin
          trigger_pending_q <= 1'b0;
        end else begin
          trigger_count_q <= trigger_count_q - 1'b1;
        end
      end
      line_trigger_o <= trigger_due_q && !halted_q;
      line_event_o   <= trigger_due_q && !halted_q ? trigger_due_index_q : '0;
    end
  end

  // Status to the register file
  always_comb begin
    status_o              = '0;
    status_o.running      = !idle;
    status_o.armed        = armed;
    status_o.stopping     = stopping;
    status_o.flip_pending = flip_pending_q;
    status_o.ready        = ready_o;
    status_o.delays_ready = delays_ready_q;
    status_o.page         = page_q;
  end

  // Event pulses to the register file
  always_comb begin
    evt_o                       = '0;
    evt_o.flag[HALT_CAUSES-1:0] = cause;
    evt_o.flag[FLAG_HV_FAULT]   = fault_i;
    evt_o.flag[FLAG_STOPPED]    = stop_end;
    evt_o.run_clear             = halt || stop_end;
    evt_o.halt                  = halt;
    evt_o.halt_cause            = cause_low;
    evt_o.event_started         = take_start;
    evt_o.frame_started         = take_start && word_q.frame;
    if (cause_low == CAUSE_W'(FLAG_RANGE) || cause_low == CAUSE_W'(FLAG_OVERRUN)) begin
      evt_o.halt_page  = prep_page_q;
      evt_o.halt_index = prep_index_q;
    end else if (started_valid_q) begin
      evt_o.halt_page  = started_page_q;
      evt_o.halt_index = started_index_q;
    end else if (prep_valid_q) begin
      evt_o.halt_page  = prep_page_q;
      evt_o.halt_index = prep_index_q;
    end
    if (!halt) begin
      evt_o.halt_page  = '0;
      evt_o.halt_index = '0;
    end
  end

`ifndef SYNTHESIS
  // Spacing of the starts within a run
  logic [  PRI_W:0] since_start_q;
  logic [PRI_W-1:0] last_pri_q;
  logic             seen_clock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '0;
      last_pri_q    <= '0;
      seen_clock_q  <= 1'b0;
    end else begin
      seen_clock_q <= 1'b1;
      if (take_start) begin
        since_start_q <= (PRI_W + 1)'(1);
        last_pri_q    <= desc_q.pri;
      end else if (since_start_q != '1) begin
        since_start_q <= since_start_q + 1'b1;
      end
    end
  end

  // Compare the spacing with the PRI
  // A slave starts on the master's word and sees another spacing only when its
  // own copy of the event differs. Its assertion then expects the busy halt of
  // the next cycle, so it also fires for a differing copy that ends in time.
  logic spacing_exact;

  assign spacing_exact = since_start_q == (PRI_W + 1)'(last_pri_q);

  a_start_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      take_start && started_valid_q && sync_master |-> spacing_exact)
  else $error("event starts not exactly PRI apart");

  a_start_spacing_slave :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      take_start && started_valid_q && !sync_master && !spacing_exact |=> halt)
  else $error("slave start not PRI after the last one and no halt follows");

  a_start_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      fire_ctrl_o.start |-> word_ok_q && !halted_q && !fire_ctrl_o.clamp)
  else $error("start while halted, clamped or with the delays not ready");

  kdb_tx_sync_e sent_command;

  assign sent_command = kdb_tx_sync_e'(sync_o[$bits(kdb_tx_sync_e)-1:0]);

  a_sync_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (!sync_master || sent_command == SYNC_NONE) |-> sync_o == '0)
  else $error("sync word with no command or from a slave");

  a_halt_after_reset :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !seen_clock_q |-> halt_o)
  else $error("halt_out low before the first clock after reset");

  a_halt_follows_state :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) seen_clock_q |-> halt_o == halted_q)
  else $error("halt_out apart from the halted state");

  a_halt_clamps :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      halt ##1 !ctrl_i.run_set |-> ##1 fire_ctrl_o.clamp)
  else $error("halt without the clamp two cycles later");

  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fetch_req_o.valid |=> !fetch_req_o.valid)
  else $error("two fetches in a row");

  a_ready_state :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ready_o |-> armed || active)
  else $error("ready_out outside armed or active");

  a_master_word_ok :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sync_master && word_present |-> word_ok_q || idle)
  else $error("the master sent a word that its own state does not accept");

`endif

endmodule
