// Kigoma-DBF line sequencer

module kdb_line_seq
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  sample_en_i,
    input  logic                                  trigger_i,
    input  logic           [         RING_AW-1:0] holdoff_i,
    input  logic                                  push_i,
    input  kdb_desc_t                             desc_i,
    input  logic                                  flush_i,
    output logic           [                 1:0] queue_count_o,
    output kdb_use_t                              table_use_o,
    output kdb_setup_req_t                        setup_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kdb_setup_rsp_t                        setup_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  sample_we_o,
    output logic           [         RING_AW-1:0] sample_addr_o,
    output kdb_period_t                           period_o,
    output kdb_line_t      [CFG.line_entries-1:0] line_tab_o,
    output kdb_evt_t                              evt_o
);

  localparam int ENTRIES = CFG.line_entries;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int PTR_W = ENTRY_W + 1;
  localparam int SETS = 2;
  localparam int DRAIN_PERIODS = 64;
  localparam int HN_W = LSAMPLE_W + 1;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LSAMPLE_W-1:0] lsample_t;

  // Sample enable spacing
  logic     [3:0] gap_q;
  logic           accept;
  logic           reject;
  lsample_t       sample_q;

  assign accept = sample_en_i && int'(gap_q) >= MIN_PERIOD;
  assign reject = sample_en_i && !accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q         <= 4'(MIN_PERIOD);
      sample_q      <= '0;
      sample_we_o   <= 1'b0;
      sample_addr_o <= '0;
    end else begin
      if (accept) begin
        gap_q <= 4'd1;
      end else if (int'(gap_q) < MIN_PERIOD) begin
        gap_q <= gap_q + 1'b1;
      end
      if (accept) begin
        sample_q <= sample_q + 1'b1;
      end
      sample_we_o   <= accept;
      sample_addr_o <= sample_q[RING_AW-1:0];
    end
  end

  // Descriptor queue
  logic      [1:0] queue_count;
  kdb_desc_t       queue_head;
  logic      [1:0] queue_valid;
  kdb_desc_t       queue_entry [2];
  logic            commit;

  kdb_desc_queue #(
      .desc_t(kdb_desc_t)
  ) u_desc_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push_i),
      .desc_i (desc_i),
      .pop_i  (commit),
      .flush_i(flush_i),
      .count_o(queue_count),
      .head_o (queue_head),
      .valid_o(queue_valid),
      .entry_o(queue_entry)
  );

  assign queue_count_o = queue_count;

  // Line table
  logic      [ENTRIES-1:0]            valid_q;
  logic      [ENTRIES-1:0]            closed_q;
  logic      [ENTRIES-1:0]            drop_q;
  logic      [ENTRIES-1:0]            mark_q;
  logic      [ENTRIES-1:0]            has_set_q;
  logic      [ENTRIES-1:0]            set_sel_q;
  logic      [ENTRIES-1:0]            ready_q;
  logic      [ENTRIES-1:0]            done_q;
  lsample_t  [ENTRIES-1:0]            base_q;
  lsample_t  [ENTRIES-1:0]            own_end_q;
  lsample_t  [ENTRIES-1:0]            stamp_q;
  logic      [ENTRIES-1:0][IDX_W-1:0] last_n_q;
  kdb_desc_t                          desc_q        [ENTRIES];

  ptr_t                               alloc_ptr_q;
  ptr_t                               free_ptr_q;
  ptr_t                               out_ptr_q;
  ptr_t                               set_ptr_q;
  logic                               running_q;
  lsample_t                           running_acq_q;

  logic      [  PTR_W-1:0]            line_count;

  assign line_count = alloc_ptr_q - free_ptr_q;

  // Close the running line at a trigger
  entry_t run_idx;
  logic   closing;
  logic   run_short;
  logic   abort;
  logic   truncate;
  logic   drop_line;
  logic   pop;
  logic   table_room;
  entry_t commit_idx;
  ptr_t   alloc_ptr_after_pop;

  assign run_idx             = entry_t'(alloc_ptr_q - 1'b1);
  assign closing             = trigger_i && running_q;
  assign run_short           = running_acq_q < lsample_t'(desc_q[run_idx].depth);
  assign abort               = closing && run_short;
  assign truncate            = abort && int'(running_acq_q) >= DEPTH_MIN;
  assign drop_line           = abort && int'(running_acq_q) < DEPTH_MIN && running_acq_q != '0;

  // A line that acquired nothing has no period of its own and leaves the table at once
  assign pop                 = abort && running_acq_q == '0;
  assign alloc_ptr_after_pop = pop ? alloc_ptr_q - 1'b1 : alloc_ptr_q;

  // Commit the queue head
  assign table_room          = int'(line_count) - int'(pop) < ENTRIES;
  assign commit              = trigger_i && queue_count != '0 && table_room;
  assign commit_idx          = entry_t'(alloc_ptr_after_pop);

  // Head of the output order
  entry_t head;
  logic   head_active;

  assign head = entry_t'(out_ptr_q);
  assign head_active = out_ptr_q != alloc_ptr_q && valid_q[head] && !done_q[head];

  // Output index of the next period, two stages behind the pointers
  lsample_t               head_m_q;
  logic signed [HN_W-1:0] head_n_q;
  logic        [     1:0] stale_q;
  logic                   stale_set;
  logic                   fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_m_q <= '0;
      head_n_q <= '0;
      stale_q  <= 2'b11;
    end else begin
      head_m_q <= sample_q - base_q[head];
      head_n_q <= $signed({1'b0, head_m_q}) - $signed(HN_W'(holdoff_i));
      stale_q  <= stale_set ? 2'b11 : {1'b0, stale_q[1]};
    end
  end

  assign fresh = stale_q == '0;

  // Period of an accepted enable
  logic head_live;
  logic head_in_range;
  logic head_first;
  logic turn_drop;
  logic late;
  logic out_valid;
  logic out_last;
  logic head_closing;

  assign head_live = head_active && fresh;
  assign head_first = head_n_q == '0;
  assign head_in_range = !head_n_q[HN_W-1] && head_n_q[LSAMPLE_W-1:0] <= lsample_t'(last_n_q[head]);
  assign late = head_live && head_first && !drop_q[head] && !(has_set_q[head] && ready_q[head]);
  assign turn_drop = head_live && head_first && (drop_q[head] || late);
  assign out_valid = turn_drop || (head_live && head_in_range && !drop_q[head]);
  assign out_last = turn_drop || (out_valid && head_n_q[LSAMPLE_W-1:0] == lsample_t'(last_n_q[head]));
  assign head_closing = closing && head == run_idx && head_active;

  logic advance;

  assign advance = accept && out_last;
  assign stale_set = advance
      || (pop && entry_t'(out_ptr_q) == run_idx)
      || (commit && out_ptr_q == alloc_ptr_after_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_o <= '0;
    end else begin
      period_o <= '0;
      if (accept) begin
        period_o.start       <= 1'b1;
        period_o.tag.valid   <= out_valid;
        period_o.tag.first   <= out_valid && head_first;
        period_o.tag.last    <= out_last;
        period_o.tag.drop    <= turn_drop;
        period_o.tag.mark    <= mark_q[head] || (head_closing && truncate) || turn_drop;
        period_o.tag.entry   <= 3'(head);
        period_o.tag.line_id <= desc_q[head].line_id;
        period_o.tag.n       <= turn_drop ? '0 : head_n_q[IDX_W-1:0];
        period_o.m           <= head_live ? head_m_q : '0;
        period_o.set_sel     <= set_sel_q[head];
        period_o.line_base   <= base_q[head][RING_AW-1:0];
        period_o.own_end     <= head_closing ? running_acq_q : own_end_q[head];
        period_o.own_open    <= !(closed_q[head] || head_closing);
      end
    end
  end

  // Free an entry after its drain
  entry_t   free_idx;
  lsample_t free_age;
  logic     free_now;

  assign free_idx = entry_t'(free_ptr_q);
  assign free_age = sample_q - stamp_q[free_idx];
  assign free_now = line_count != '0 && valid_q[free_idx] && done_q[free_idx]
      && int'(free_age) > DRAIN_PERIODS;

  // Context sets
  logic   [SETS-1:0] set_busy_q;
  entry_t [SETS-1:0] set_owner_q;
  entry_t            set_idx;
  logic              set_pending;
  logic              set_skip;
  logic              set_assign;
  logic              set_free;
  logic              set_pick;
  logic   [SETS-1:0] set_release;
  logic              setup_done;

  assign set_idx = entry_t'(set_ptr_q);
  assign set_pending = set_ptr_q != alloc_ptr_q;
  assign set_skip = set_pending && (drop_q[set_idx] || done_q[set_idx] || has_set_q[set_idx]);
  assign set_free = !(&set_busy_q);
  assign set_pick = set_busy_q[0];
  assign set_assign = set_pending && !set_skip && set_free && !trigger_i && !accept;
  assign setup_done = setup_rsp_i.done && set_busy_q[setup_rsp_i.set_sel] && !setup_req_o.valid;

  always_comb begin
    set_release = '0;
    if ((drop_line || pop) && has_set_q[run_idx]) begin
      set_release[set_sel_q[run_idx]] = 1'b1;
    end
    if (advance && has_set_q[head]) begin
      set_release[set_sel_q[head]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy_q  <= '0;
      set_owner_q <= '0;
      setup_req_o <= '0;
    end else begin
      setup_req_o.valid <= 1'b0;
      for (int s = 0; s < SETS; s++) begin
        if (set_release[s]) begin
          set_busy_q[s] <= 1'b0;
        end
      end
      if (set_assign) begin
        set_busy_q[set_pick]  <= 1'b1;
        set_owner_q[set_pick] <= set_idx;
        setup_req_o.valid     <= 1'b1;
        setup_req_o.set_sel   <= set_pick;
        setup_req_o.desc      <= desc_q[set_idx];
      end
    end
  end

  // Pointers and the running line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      free_ptr_q    <= '0;
      out_ptr_q     <= '0;
      set_ptr_q     <= '0;
      running_q     <= 1'b0;
      running_acq_q <= '0;
    end else begin
      alloc_ptr_q <= commit ? alloc_ptr_after_pop + 1'b1 : alloc_ptr_after_pop;
      if (free_now) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end
      if (advance) begin
        out_ptr_q <= out_ptr_q + 1'b1;
      end
      if (pop && set_ptr_q == alloc_ptr_q) begin
        set_ptr_q <= alloc_ptr_after_pop;
      end else if (set_assign || set_skip) begin
        set_ptr_q <= set_ptr_q + 1'b1;
      end

      if (commit) begin
        running_q     <= 1'b1;
        running_acq_q <= lsample_t'(accept);
      end else if (closing) begin
        running_q <= 1'b0;
      end else if (running_q && accept && running_acq_q != '1) begin
        running_acq_q <= running_acq_q + 1'b1;
      end
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      closed_q  <= '0;
      drop_q    <= '0;
      mark_q    <= '0;
      has_set_q <= '0;
      set_sel_q <= '0;
      ready_q   <= '0;
      done_q    <= '0;
      base_q    <= '0;
      own_end_q <= '0;
      stamp_q   <= '0;
      last_n_q  <= '0;
    end else begin
      // Mark lines in flight on a spacing error
      if (reject) begin
        mark_q <= mark_q | (valid_q & ~done_q);
      end

      // Setup completion
      if (setup_done && has_set_q[set_owner_q[setup_rsp_i.set_sel]]) begin
        ready_q[set_owner_q[setup_rsp_i.set_sel]] <= 1'b1;
      end

      if (set_assign) begin
        has_set_q[set_idx] <= 1'b1;
        set_sel_q[set_idx] <= set_pick;
        ready_q[set_idx]   <= 1'b0;
      end

      // Last period of the head line
      if (advance) begin
        done_q[head]  <= 1'b1;
        drop_q[head]  <= turn_drop;
        stamp_q[head] <= sample_q;
        if (has_set_q[head]) begin
          has_set_q[head] <= 1'b0;
        end
      end

      // Close, truncate or drop the running line
      if (closing) begin
        closed_q[run_idx]  <= 1'b1;
        own_end_q[run_idx] <= running_acq_q;
        if (truncate) begin
          last_n_q[run_idx] <= IDX_W'(running_acq_q - 1'b1);
          mark_q[run_idx]   <= 1'b1;
        end
        if (drop_line) begin
          drop_q[run_idx]    <= 1'b1;
          has_set_q[run_idx] <= 1'b0;
        end
        if (pop) begin
          valid_q[run_idx]   <= 1'b0;
          has_set_q[run_idx] <= 1'b0;
        end
      end

      if (free_now) begin
        valid_q[free_idx] <= 1'b0;
      end

      // New line
      if (commit) begin
        valid_q[commit_idx]   <= 1'b1;
        closed_q[commit_idx]  <= 1'b0;
        drop_q[commit_idx]    <= 1'b0;
        mark_q[commit_idx]    <= 1'b0;
        has_set_q[commit_idx] <= 1'b0;
        ready_q[commit_idx]   <= 1'b0;
        done_q[commit_idx]    <= 1'b0;
        base_q[commit_idx]    <= sample_q;
        own_end_q[commit_idx] <= '0;
        last_n_q[commit_idx]  <= IDX_W'(queue_head.depth - 1'b1);
      end
    end
  end

  // Descriptors carry no control state, so they are left out of reset
  always_ff @(posedge clk) begin
    if (commit) begin
      desc_q[commit_idx] <= queue_head;
    end
  end

  // Line parameters for the datapath
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      line_tab_o[e].line_id    = desc_q[e].line_id;
      line_tab_o[e].beams      = desc_q[e].beams;
      line_tab_o[e].win_bank   = desc_q[e].win_bank;
      line_tab_o[e].fir_bank   = desc_q[e].fir_bank;
      line_tab_o[e].coh_en     = desc_q[e].coh_en;
      line_tab_o[e].coh_window = desc_q[e].coh_window;
      line_tab_o[e].coh_eps    = desc_q[e].coh_eps;
      line_tab_o[e].decim      = desc_q[e].decim;
      line_tab_o[e].gain_shift = desc_q[e].gain_shift;
      line_tab_o[e].cic_shift  = desc_q[e].cic_shift;
      line_tab_o[e].nco_inc    = desc_q[e].nco_inc;
      for (int b = 0; b < MAX_BEAMS; b++) begin
        line_tab_o[e].nco_phase[b] = desc_q[e].beam[b].nco_phase;
        line_tab_o[e].t_start[b]   = desc_q[e].beam[b].t_start;
      end
    end
  end

  // Tables in use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_use_o <= '0;
    end else begin
      table_use_o.lines    <= 4'(line_count);
      table_use_o.any      <= queue_count != '0 || line_count != '0;
      table_use_o.win_bank <= '0;
      table_use_o.fir_bank <= '0;
      for (int q = 0; q < 2; q++) begin
        if (queue_valid[q]) begin
          table_use_o.win_bank[queue_entry[q].win_bank] <= 1'b1;
          table_use_o.fir_bank[queue_entry[q].fir_bank] <= 1'b1;
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (valid_q[e]) begin
          table_use_o.win_bank[desc_q[e].win_bank] <= 1'b1;
          table_use_o.fir_bank[desc_q[e].fir_bank] <= 1'b1;
        end
      end
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o                       <= '0;
      evt_o.flag[FLAG_TRIG_EMPTY] <= trigger_i && queue_count == '0;
      evt_o.flag[FLAG_TRIG_FULL]  <= trigger_i && queue_count != '0 && !table_room;
      evt_o.flag[FLAG_ABORT]      <= abort;
      evt_o.flag[FLAG_SETUP_LATE] <= accept && late;
      evt_o.flag[FLAG_SPACING]    <= reject;
      evt_o.line_done             <= advance && !turn_drop;
      evt_o.line_aborted          <= abort;
      evt_o.trig_ignored          <= trigger_i && !commit;
    end
  end

`ifndef SYNTHESIS
  // Assertions use the reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  initial begin
    assert (ENTRIES == 2 ** ENTRY_W && ENTRIES <= 8)
    else $error("line table entries must be a power of two up to eight");
  end

  a_queue_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) queue_count <= 2'd2)
  else $error("descriptor queue over two");

  a_table_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) int'(line_count) <= ENTRIES)
  else $error("line table over its entries");

  a_holdoff_min :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) int'(holdoff_i) >= HOLDOFF_MIN)
  else $error("hold-off below the minimum depth");

  // Output order
  kdb_out_tag_t prev_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_tag_q <= '0;
    end else if (period_o.start) begin
      prev_tag_q <= period_o.tag;
    end
  end

  a_n_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_o.start && period_o.tag.valid && !period_o.tag.first |->
      prev_tag_q.valid && !prev_tag_q.last && prev_tag_q.entry == period_o.tag.entry
      && period_o.tag.n == prev_tag_q.n + 1'b1)
  else $error("output index did not step by one within a line");

  a_one_line_out :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_o.start && period_o.tag.valid && period_o.tag.first && prev_tag_q.valid |->
      prev_tag_q.last)
  else $error("a line started output before the previous one finished");

  a_entry_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_o.start && period_o.tag.valid && period_o.tag.first && prev_tag_q.valid |->
      period_o.tag.entry == 3'(entry_t'(prev_tag_q.entry + 1'b1)))
  else $error("lines left the output order");

  a_set_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      &set_busy_q |-> set_owner_q[0] != set_owner_q[1])
  else $error("one line owns both context sets");

  a_set_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      has_set_q[set_owner_q[0]] && set_sel_q[set_owner_q[0]] == 1'b0 |-> set_busy_q[0])
  else $error("a line holds a free context set");

  a_head_behind_alloc :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ptr_t'(alloc_ptr_q - out_ptr_q) <= line_count)
  else $error("output pointer outside the line table");

  a_sample_en_period :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sample_we_o |-> period_o.start)
  else $error("period command without a sample write");
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
