// Color-flow input stream and ensemble writer

module kdb_cf_ingest
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type settings_t = kdb_cf_settings_t,
    parameter type ens_t = kdb_cf_ens_t,
    parameter type wr_t = kdb_cf_wr_req_t,
    parameter type full_t = kdb_cf_full_t,
    parameter type read_ctl_t = kdb_cf_read_ctl_t,
    parameter type page_evt_t = kdb_cf_page_evt_t,
    parameter type events_t = kdb_cf_events_t,
    parameter type status_t = kdb_cf_status_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic      [ BEAT_W-1:0] s_axis_tdata,
    input  logic      [  TID_W-1:0] s_axis_tid,
    input  logic      [TUSER_W-1:0] s_axis_tuser,
    input  logic                    s_axis_tlast,
    input  settings_t               settings_i,
    output wr_t                     wr_o,
    output full_t                   full_o,
    input  read_ctl_t               read_ctl_i,
    output page_evt_t               page_evt_o,
    output events_t                 events_o,
    output status_t                 status_o
);

  localparam int BEAMS = BEAMS_MAX;

  typedef enum logic [1:0] {
    MODE_IDLE  = 2'd0,
    MODE_ARMED = 2'd1,
    MODE_RUN   = 2'd2
  } mode_e;

  // Register the ensemble shape
  // The shape only changes while RUN is clear, so the products below settle
  // before the first beat of an ensemble needs them.
  logic [   N_W-1:0] rounds_q;
  logic [   L_W-1:0] lines_q;
  logic [   B_W-1:0] beams_q;
  logic [   D_W-1:0] gates_q;
  logic [   D_W-1:0] gates_last_q;
  logic [HOLD_W-1:0] hold_limit_q;
  logic [ADDR_W-1:0] slot_words_q;
  logic              run;

  assign run = settings_i.run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rounds_q     <= N_W'(ROUNDS_MIN);
      lines_q      <= L_W'(1);
      beams_q      <= B_W'(1);
      gates_q      <= D_W'(GATES_MIN);
      gates_last_q <= D_W'(GATES_MIN - 1);
      hold_limit_q <= '0;
      slot_words_q <= '0;
    end else begin
      rounds_q     <= settings_i.ens.rounds;
      lines_q      <= settings_i.ens.lines;
      beams_q      <= settings_i.ens.beams;
      gates_q      <= settings_i.ens.gates;
      gates_last_q <= settings_i.ens.gates - 1'b1;
      hold_limit_q <= settings_i.hold;
      slot_words_q <= ADDR_W'(settings_i.ens.gates) * ADDR_W'(settings_i.ens.rounds);
    end
  end

  // Form the beam offsets b*D*N and the line step B*D*N by adds
  logic [ BEAMS-1:0][ADDR_W-1:0] beam_offset;
  logic [ADDR_W-1:0]             line_step;
  logic [ BEAMS-1:0]             beam_used;

  always_comb begin
    beam_offset[0] = '0;
    beam_offset[1] = slot_words_q;
    beam_offset[2] = slot_words_q << 1;
    beam_offset[3] = slot_words_q + (slot_words_q << 1);
    case (beams_q)
      B_W'(1): line_step = slot_words_q;
      B_W'(2): line_step = slot_words_q << 1;
      B_W'(3): line_step = beam_offset[3];
      default: line_step = slot_words_q << 2;
    endcase
    for (int beam = 0; beam < BEAMS; beam++) begin
      beam_used[beam] = B_W'(beam) < beams_q;
    end
  end

  // Buffer ownership
  logic                            buf_start_q;
  logic                            buf_start_buffer_q;
  ens_t                            buf_start_ens_q;
  logic                            buf_fault_q;
  logic              [ SLOT_W-1:0] buf_fault_slot_q;
  logic                            buf_complete_q;
  logic                            buf_abort_q;
  kdb_cf_buf_state_e [BUFFERS-1:0] buf_state;
  logic              [BUFFERS-1:0] buf_free;

  kdb_cf_ingest_buffers #(
      .CFG       (CFG),
      .ens_t     (ens_t),
      .full_t    (full_t),
      .read_ctl_t(read_ctl_t)
  ) u_buffers (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (buf_start_q),
      .start_buffer_i(buf_start_buffer_q),
      .start_ens_i   (buf_start_ens_q),
      .fault_i       (buf_fault_q),
      .fault_slot_i  (buf_fault_slot_q),
      .complete_i    (buf_complete_q),
      .abort_i       (buf_abort_q),
      .read_ctl_i    (read_ctl_i),
      .state_o       (buf_state),
      .free_o        (buf_free),
      .full_o        (full_o)
  );

  // Register every port beat before it is classified
  // The head and tail registers form a two-beat queue, so the port reaches
  // only flops and a beat taken while the head waits has a place. The beat
  // to classify always sits in the head register, because a multiplexer
  // between two registers in front of the classification missed the clock.
  logic               ready_q;
  logic               port_beat;
  logic               head_valid_q;
  logic [ BEAT_W-1:0] head_data_q;
  logic [  TID_W-1:0] head_tid_q;
  logic [TUSER_W-1:0] head_tuser_q;
  logic               head_last_q;
  logic               tail_valid_q;
  logic [ BEAT_W-1:0] tail_data_q;
  logic [  TID_W-1:0] tail_tid_q;
  logic [TUSER_W-1:0] tail_tuser_q;
  logic               tail_last_q;
  logic               head_valid;
  logic [ BEAT_W-1:0] head_data;
  logic [  TID_W-1:0] head_tid;
  logic               head_first;
  logic               head_mark;
  logic               head_last;

  assign port_beat  = s_axis_tvalid && ready_q;

  assign head_valid = head_valid_q;
  assign head_data  = head_data_q;
  assign head_tid   = head_tid_q;
  assign head_first = head_tuser_q[0];
  assign head_mark  = head_tuser_q[1];
  assign head_last  = head_last_q;

  // Ensemble, firing and line state
  mode_e mode_q, mode_d;
  logic ens_open_q, ens_open_d;
  logic storing_q, storing_d;
  logic buffer_q, buffer_d;
  logic page_q, page_d;
  logic holding_q, holding_d;
  logic [HOLD_W-1:0] hold_count_q, hold_count_d;
  logic [BEAMS-1:0] fill_q, fill_d;
  logic fill_closing_q, fill_closing_d;
  logic [LINE_W-1:0] line_q, line_d;
  logic [ROUND_W-1:0] round_q, round_d;
  logic [SLOT_W-1:0] slot_base_q, slot_base_d;
  logic [BEAMS-1:0] started_q, started_d;
  logic [BEAMS-1:0] ended_q, ended_d;
  logic [BEAMS-1:0] long_q, long_d;
  logic [BEAMS-1:0] marked_q, marked_d;
  logic [BEAMS-1:0][D_W-1:0] gate_q, gate_d;
  logic [BEAMS-1:0][ADDR_W-1:0] ptr_q, ptr_d;
  logic [BEAMS-1:0][ADDR_W-1:0] base_q, base_d;

  // Per-beam views of the registers
  // A line that has not started writes from the firing's base and counts
  // from gate 0, so closing a firing leaves the pointers and gate counts
  // alone. This keeps the late close decision off their 100 flops.
  logic [BEAMS-1:0][ADDR_W-1:0] line_ptr;
  logic [BEAMS-1:0][   D_W-1:0] line_gate;
  logic [BEAMS-1:0]             gate_past;
  logic [BEAMS-1:0]             gate_last;
  logic [BEAMS-1:0][ADDR_W-1:0] ptr_step;
  logic [BEAMS-1:0][ADDR_W-1:0] base_next_line;
  logic [BEAMS-1:0][ADDR_W-1:0] base_next_round;
  logic [ROUND_W:0]             round_next;
  logic                         last_line;
  logic                         last_round;
  logic [BEAMS-1:0]             fill_pick;
  logic [TID_W-1:0]             fill_beam;

  always_comb begin
    round_next = ROUND_W'(round_q) + 1'b1;
    last_line  = L_W'(line_q) + 1'b1 == lines_q;
    last_round = N_W'(round_next) == rounds_q;
    for (int beam = 0; beam < BEAMS; beam++) begin
      line_ptr[beam]        = started_q[beam] ? ptr_q[beam] : base_q[beam];
      line_gate[beam]       = started_q[beam] ? gate_q[beam] : '0;
      gate_past[beam]       = line_gate[beam] == gates_q;
      gate_last[beam]       = line_gate[beam] == gates_last_q;
      ptr_step[beam]        = line_ptr[beam] + ADDR_W'(rounds_q);
      base_next_line[beam]  = base_q[beam] + line_step;
      base_next_round[beam] = beam_offset[beam] + ADDR_W'(round_next);
    end
    fill_pick = fill_q & -fill_q;
    fill_beam = '0;
    for (int beam = BEAMS - 1; beam >= 0; beam--) begin
      if (fill_q[beam]) begin
        fill_beam = TID_W'(beam);
      end
    end
  end

  // Decide what the beat or the fill does this cycle
  logic                 consume;
  logic                 start_try;
  logic                 start_store;
  logic                 start_lost;
  logic                 line_beat;
  logic                 store_now;
  logic                 write_buffer;
  logic                 write_en;
  logic    [ADDR_W-1:0] write_addr;
  logic    [BEAT_W-1:0] write_data;
  logic                 fault_en;
  logic    [ TID_W-1:0] fault_beam;
  logic                 complete;
  logic                 abort;
  logic                 fresh;
  logic                 free_buffer;
  events_t              event_d;

  assign free_buffer = buf_free != '0;

  always_comb begin
    mode_d         = mode_q;
    ens_open_d     = ens_open_q;
    storing_d      = storing_q;
    buffer_d       = buffer_q;
    page_d         = page_q;
    holding_d      = holding_q;
    hold_count_d   = hold_count_q;
    fill_d         = fill_q;
    fill_closing_d = fill_closing_q;
    line_d         = line_q;
    round_d        = round_q;
    slot_base_d    = slot_base_q;
    started_d      = started_q;
    ended_d        = ended_q;
    long_d         = long_q;
    marked_d       = marked_q;
    gate_d         = gate_q;
    ptr_d          = ptr_q;
    base_d         = base_q;
    consume        = 1'b0;
    start_try      = 1'b0;
    start_store    = 1'b0;
    start_lost     = 1'b0;
    line_beat      = 1'b0;
    write_en       = 1'b0;
    write_addr     = line_ptr[head_tid];
    write_data     = head_data;
    fault_en       = 1'b0;
    fault_beam     = head_tid;
    complete       = 1'b0;
    abort          = 1'b0;
    fresh          = 1'b0;
    event_d        = '0;

    // Leave, arm or run
    if (!run) begin
      if (mode_q != MODE_IDLE) begin
        mode_d     = MODE_IDLE;
        ens_open_d = 1'b0;
        holding_d  = 1'b0;
        fill_d     = '0;
        if (ens_open_q && storing_q) begin
          abort           = 1'b1;
          event_d.stopped = 1'b1;
        end
      end
      fresh             = 1'b1;
      consume           = head_valid;
      event_d.idle_beat = head_valid;
    end else if (mode_q != MODE_RUN) begin
      mode_d = MODE_ARMED;
      fresh  = 1'b1;
      if (head_valid && head_first && head_tid == '0) begin
        mode_d    = MODE_RUN;
        fresh     = 1'b0;
        start_try = 1'b1;
      end else begin
        consume           = head_valid;
        event_d.idle_beat = head_valid;
      end
    end else if (fill_q != '0) begin
      // Write one zero beat of the first beam left to fill
      fault_en             = 1'b1;
      fault_beam           = fill_beam;
      write_addr           = line_ptr[fill_beam];
      write_data           = '0;
      started_d[fill_beam] = 1'b1;
      if (!gate_past[fill_beam]) begin
        write_en          = storing_q;
        ptr_d[fill_beam]  = ptr_step[fill_beam];
        gate_d[fill_beam] = line_gate[fill_beam] + 1'b1;
      end
      if (gate_past[fill_beam] || gate_last[fill_beam]) begin
        fill_d              = fill_q & ~fill_pick;
        ended_d[fill_beam]  = 1'b1;
        event_d.filled_line = fill_closing_q;
      end
    end else if (holding_q) begin
      // Wait for a free buffer, at most the hold-off bound
      if (free_buffer || hold_count_q == hold_limit_q) begin
        holding_d = 1'b0;
        start_try = 1'b1;
      end else begin
        hold_count_d = hold_count_q + 1'b1;
      end
    end else if (head_valid) begin
      if (B_W'(head_tid) >= beams_q) begin
        consume         = 1'b1;
        event_d.bad_tid = 1'b1;
      end else if (head_first && !ens_open_q) begin
        start_try = 1'b1;
      end else if (head_first && started_q[head_tid]) begin
        // Close the firing on a repeated first beat and keep the beat
        // The beam's own line ends here, so it counts as short below D
        // beats. Lines of other beams are only cut and count as filled.
        fill_d             = beam_used & ~ended_q;
        fill_closing_d     = 1'b1;
        event_d.closed     = 1'b1;
        event_d.short_line = !ended_q[head_tid] && !gate_past[head_tid];
      end else if (head_first || (ens_open_q && started_q[head_tid] && !ended_q[head_tid])) begin
        line_beat = 1'b1;
      end else begin
        consume          = 1'b1;
        event_d.no_start = 1'b1;
      end
    end

    // Start an ensemble on a free buffer, or discard it after the hold-off
    if (start_try) begin
      if (free_buffer) begin
        start_store = 1'b1;
        storing_d   = 1'b1;
        buffer_d    = buf_free[0] ? 1'b0 : 1'b1;
        page_d      = settings_i.ens.page;
        ens_open_d  = 1'b1;
        line_beat   = 1'b1;
      end else if (holding_q || hold_limit_q == '0) begin
        start_lost   = 1'b1;
        storing_d    = 1'b0;
        ens_open_d   = 1'b1;
        line_beat    = 1'b1;
        event_d.lost = 1'b1;
      end else begin
        holding_d    = 1'b1;
        hold_count_d = HOLD_W'(1);
      end
    end

    // Write the beat into its line
    store_now = start_store || (storing_q && !start_lost);
    if (line_beat) begin
      consume             = 1'b1;
      started_d[head_tid] = 1'b1;
      if (!gate_past[head_tid]) begin
        write_en         = store_now;
        ptr_d[head_tid]  = ptr_step[head_tid];
        gate_d[head_tid] = line_gate[head_tid] + 1'b1;
      end else begin
        fault_en          = 1'b1;
        long_d[head_tid]  = 1'b1;
        event_d.long_line = !long_q[head_tid];
      end
      if (head_mark) begin
        fault_en            = 1'b1;
        marked_d[head_tid]  = 1'b1;
        event_d.marked_line = !marked_q[head_tid];
      end
      if (head_last) begin
        if (!gate_past[head_tid] && !gate_last[head_tid]) begin
          fault_en           = 1'b1;
          fill_d[head_tid]   = 1'b1;
          fill_closing_d     = 1'b0;
          event_d.short_line = 1'b1;
        end else begin
          ended_d[head_tid] = 1'b1;
        end
      end
    end

    // Close the firing once every beam line has ended
    if (mode_q == MODE_RUN && run && ens_open_q && fill_d == '0
        && (ended_d | ~beam_used) == '1) begin
      started_d = '0;
      ended_d   = '0;
      long_d    = '0;
      marked_d  = '0;
      if (last_line) begin
        line_d      = '0;
        slot_base_d = '0;
        if (last_round) begin
          round_d    = '0;
          ens_open_d = 1'b0;
          complete   = storing_q;
          base_d     = beam_offset;
        end else begin
          round_d = round_next[ROUND_W-1:0];
          base_d  = base_next_round;
        end
      end else begin
        line_d      = line_q + 1'b1;
        slot_base_d = slot_base_q + SLOT_W'(beams_q);
        base_d      = base_next_line;
      end
    end

    // Start every firing state afresh while not aligned
    if (fresh) begin
      line_d      = '0;
      round_d     = '0;
      slot_base_d = '0;
      started_d   = '0;
      ended_d     = '0;
      long_d      = '0;
      marked_d    = '0;
      base_d      = beam_offset;
    end
  end

  assign write_buffer = start_store ? buffer_d : buffer_q;

  // Advance the input queue
  // The head takes the tail's beat, or else the port's, whenever it is
  // empty or consumed. Ready needs one free place for the next beat.
  logic head_load;
  logic head_valid_d;
  logic tail_valid_d;
  logic ready_d;

  assign head_load    = !head_valid_q || consume;
  assign head_valid_d = !head_load || tail_valid_q || port_beat;
  assign tail_valid_d = head_load ? tail_valid_q && port_beat : tail_valid_q || port_beat;
  assign ready_d      = !(head_valid_d && tail_valid_d) && fill_d == '0 && !holding_d;

  // Register the control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      head_valid_q   <= 1'b0;
      tail_valid_q   <= 1'b0;
      mode_q         <= MODE_IDLE;
      ens_open_q     <= 1'b0;
      storing_q      <= 1'b0;
      buffer_q       <= 1'b0;
      page_q         <= 1'b0;
      holding_q      <= 1'b0;
      hold_count_q   <= '0;
      fill_q         <= '0;
      fill_closing_q <= 1'b0;
      line_q         <= '0;
      round_q        <= '0;
      slot_base_q    <= '0;
      started_q      <= '0;
      ended_q        <= '0;
      long_q         <= '0;
      marked_q       <= '0;
      gate_q         <= '0;
      ptr_q          <= '0;
      base_q         <= '0;
    end else begin
      ready_q        <= ready_d;
      head_valid_q   <= head_valid_d;
      tail_valid_q   <= tail_valid_d;
      mode_q         <= mode_d;
      ens_open_q     <= ens_open_d;
      storing_q      <= storing_d;
      buffer_q       <= buffer_d;
      page_q         <= page_d;
      holding_q      <= holding_d;
      hold_count_q   <= hold_count_d;
      fill_q         <= fill_d;
      fill_closing_q <= fill_closing_d;
      line_q         <= line_d;
      round_q        <= round_d;
      slot_base_q    <= slot_base_d;
      started_q      <= started_d;
      ended_q        <= ended_d;
      long_q         <= long_d;
      marked_q       <= marked_d;
      gate_q         <= gate_d;
      ptr_q          <= ptr_d;
      base_q         <= base_d;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      if (tail_valid_q) begin
        head_data_q  <= tail_data_q;
        head_tid_q   <= tail_tid_q;
        head_tuser_q <= tail_tuser_q;
        head_last_q  <= tail_last_q;
      end else begin
        head_data_q  <= s_axis_tdata;
        head_tid_q   <= s_axis_tid;
        head_tuser_q <= s_axis_tuser;
        head_last_q  <= s_axis_tlast;
      end
    end
    if (port_beat) begin
      tail_data_q  <= s_axis_tdata;
      tail_tid_q   <= s_axis_tid;
      tail_tuser_q <= s_axis_tuser;
      tail_last_q  <= s_axis_tlast;
    end
  end

  // Register the write, the buffer updates and the events
  logic                 wr_we_q;
  logic                 wr_buffer_q;
  logic    [ADDR_W-1:0] wr_addr_q;
  logic    [BEAT_W-1:0] wr_data_q;
  logic                 claim_q;
  logic                 release_q;
  logic                 event_page_q;
  events_t              events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_we_q        <= 1'b0;
      buf_start_q    <= 1'b0;
      buf_fault_q    <= 1'b0;
      buf_complete_q <= 1'b0;
      buf_abort_q    <= 1'b0;
      claim_q        <= 1'b0;
      release_q      <= 1'b0;
      events_q       <= '0;
    end else begin
      wr_we_q        <= write_en;
      buf_start_q    <= start_store;
      buf_fault_q    <= fault_en && store_now;
      buf_complete_q <= complete;
      buf_abort_q    <= abort;
      claim_q        <= start_store;
      release_q      <= abort;
      events_q       <= event_d;
    end
  end

  always_ff @(posedge clk) begin
    wr_buffer_q        <= write_buffer;
    wr_addr_q          <= write_addr;
    wr_data_q          <= write_data;
    event_page_q       <= page_d;
    buf_start_buffer_q <= buffer_d;
    buf_start_ens_q    <= settings_i.ens;
    buf_fault_slot_q   <= slot_base_q + SLOT_W'(fault_beam);
  end

  always_comb begin
    wr_o                    = '0;
    wr_o.we                 = wr_we_q;
    wr_o.buffer             = wr_buffer_q;
    wr_o.addr               = wr_addr_q;
    wr_o.data               = wr_data_q;
    page_evt_o              = '0;
    page_evt_o.claim        = claim_q;
    page_evt_o.release_page = release_q;
    page_evt_o.page         = event_page_q;
  end

  assign s_axis_tready = ready_q;
  assign events_o      = events_q;

  always_comb begin
    status_o              = '0;
    status_o.armed        = mode_q == MODE_ARMED;
    status_o.filling      = ens_open_q && storing_q;
    status_o.holding      = holding_q;
    status_o.discarding   = ens_open_q && !storing_q;
    status_o.buffer_state = buf_state;
  end

`ifndef SYNTHESIS
  logic unused_settings;

  assign unused_settings = ^{settings_i.ens.rows, settings_i.ens.window, settings_i.ens.threshold};

  // Input protocol
  a_input_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid
      && $stable(
      {s_axis_tdata, s_axis_tid, s_axis_tuser, s_axis_tlast}
  ))
  else $error("input beat changed or withdrawn before it was taken");

  // Input queue and ready
  a_queue_not_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) head_valid_q && tail_valid_q |-> !ready_q)
  else $error("ready high with both input registers full");

  a_queue_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tail_valid_q |-> head_valid_q)
  else $error("tail register holds a beat ahead of an empty head");

  a_queue_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) head_valid_q && !consume
      |=> head_valid_q && $stable(
      {head_data_q, head_tid_q, head_tuser_q, head_last_q}
  ))
  else $error("head beat changed before it was consumed");

  a_queue_move :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tail_valid_q && consume
      |=> head_valid_q && {head_data_q, head_tid_q, head_tuser_q, head_last_q} == $past(
      {tail_data_q, tail_tid_q, tail_tuser_q, tail_last_q}
  ))
  else $error("tail beat not moved to the head register");

  a_fill_not_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_q != '0 |-> !ready_q)
  else $error("ready high during zero fill");

  a_hold_head :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) holding_q |-> head_valid_q && !ready_q)
  else $error("hold-off without a waiting first beat");

  a_hold_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      holding_q |-> hold_count_q != '0 && hold_count_q <= hold_limit_q)
  else $error("hold-off past its bound");

  // Firing state
  a_fill_used :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (fill_q & ~beam_used) == '0)
  else $error("zero fill of a beam out of range");

  a_fill_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill_q != '0 |-> ens_open_q && mode_q == MODE_RUN)
  else $error("zero fill outside an open ensemble");

  a_gate_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) mode_q == MODE_RUN |-> line_gate[0] <= gates_q
      && line_gate[1] <= gates_q && line_gate[2] <= gates_q && line_gate[3] <= gates_q)
  else $error("gate count past D");

  a_close_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      mode_q == MODE_RUN && ens_open_q && (started_q & beam_used) == beam_used |->
      (ended_q & beam_used) != beam_used)
  else $error("firing with every line ended not closed");

  a_shape_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) mode_q != MODE_IDLE |-> $stable(
      {settings_i.ens.rounds, settings_i.ens.lines, settings_i.ens.beams, settings_i.ens.gates}
  ))
  else $error("ensemble shape changed while running");

  // Writes go only to the filling buffer
  a_write_owned :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wr_o.we |-> buf_state[wr_o.buffer] == BUF_FILLING || (buf_start_q && buf_start_buffer_q == wr_o.buffer))
  else $error("write to a buffer the ingest does not own");

  a_write_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wr_o.we |-> 32'(wr_o.addr) < CFG.capacity)
  else $error("write address past the buffer");
`endif

endmodule
