// Line sequencer formal harness

module kdb_line_seq_fv
  import kdb_pkg::*;
#(
    parameter int LINE_ENTRIES = KDB_CFG_LAYOUT.line_entries,
    parameter int PART         = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sample_en_i,
    input logic                         trigger_i,
    input logic                         push_i,
    input logic           [DEPTH_W-1:0] depth_i,
    input logic                         flush_i,
    input kdb_setup_rsp_t               setup_rsp_i
);

  // Layout configuration
  localparam kdb_cfg_t CFG = '{
      channels: KDB_CFG_LAYOUT.channels,
      beams: KDB_CFG_LAYOUT.beams,
      line_entries: LINE_ENTRIES,
      fifo_depth: KDB_CFG_LAYOUT.fifo_depth
  };
  localparam int ENTRIES = CFG.line_entries;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int PTR_W = ENTRY_W + 1;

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

  // Static hold-off in its register range
  logic [RING_AW-1:0] holdoff_q;

  always_ff @(posedge clk) begin
    holdoff_q <= holdoff_q;
  end

  always_comb begin
    assume (int'(holdoff_q) >= HOLDOFF_MIN && int'(holdoff_q) <= HOLDOFF_MAX);
  end

  // Descriptor as the register file pushes it
  kdb_desc_t                             desc;
  logic           [                 1:0] queue_count;
  kdb_use_t                              table_use;
  kdb_setup_req_t                        setup_req;
  logic                                  sample_we;
  logic           [         RING_AW-1:0] sample_addr;
  kdb_period_t                           period;
  kdb_line_t      [CFG.line_entries-1:0] line_tab;
  kdb_evt_t                              evt;

  always_comb begin
    desc       = '0;
    desc.depth = depth_i;
    desc.beams = 3'd1;
  end

  always_comb begin
    if (rst_n && push_i) begin
      assume (queue_count != 2'd2);
      assume (int'(depth_i) >= DEPTH_MIN && int'(depth_i) <= DEPTH_MAX);
    end
  end

  kdb_line_seq #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_en_i  (sample_en_i),
      .trigger_i    (trigger_i),
      .holdoff_i    (holdoff_q),
      .push_i       (push_i),
      .desc_i       (desc),
      .flush_i      (flush_i),
      .queue_count_o(queue_count),
      .table_use_o  (table_use),
      .setup_req_o  (setup_req),
      .setup_rsp_i  (setup_rsp_i),
      .sample_we_o  (sample_we),
      .sample_addr_o(sample_addr),
      .period_o     (period),
      .line_tab_o   (line_tab),
      .evt_o        (evt)
  );

  // Context sets held by lines
  logic [ENTRIES-1:0] holds_set0;
  logic [ENTRIES-1:0] holds_set1;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      holds_set0[e] = u_dut.has_set_q[e] && !u_dut.set_sel_q[e];
      holds_set1[e] = u_dut.has_set_q[e] && u_dut.set_sel_q[e];
    end
  end

  // Previous period tag
  kdb_out_tag_t prev_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_tag_q <= '0;
    end else if (period.start) begin
      prev_tag_q <= period.tag;
    end
  end

  logic out_first;
  logic out_next;

  assign out_first = period.start && period.tag.valid && period.tag.first && prev_tag_q.valid;
  assign out_next  = period.start && period.tag.valid && !period.tag.first;

  // Context sets, table and queue
  if (PART == 0 || PART == 1 || PART == 2) begin : g_sets
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_set0_one : assert ((holds_set0 & (holds_set0 - 1'b1)) == '0);
        a_set1_one : assert ((holds_set1 & (holds_set1 - 1'b1)) == '0);
        a_set0_busy : assert (holds_set0 == '0 || u_dut.set_busy_q[0]);
        a_set1_busy : assert (holds_set1 == '0 || u_dut.set_busy_q[1]);
        a_set_owners :
        assert (!(&u_dut.set_busy_q) || u_dut.set_owner_q[0] != u_dut.set_owner_q[1]);
        a_table_max : assert (int'(u_dut.line_count) <= ENTRIES);
        a_queue_max : assert (queue_count <= 2'd2);
        // Invariants
        i_set_ptr : assert (PTR_W'(u_dut.set_ptr_q - u_dut.free_ptr_q) <= u_dut.line_count);
        i_run :
        assert (!(u_dut.running_q && u_dut.running_acq_q == '0) || (u_dut.line_count != '0
            && u_dut.valid_q[u_dut.run_idx] && !u_dut.done_q[u_dut.run_idx]
            && !u_dut.drop_q[u_dut.run_idx]));
      end
    end

    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      always_ff @(posedge clk) begin
        if (rst_n) begin
          i_table_valid :
          assert (PTR_W'(ENTRY_W'(e - u_dut.free_ptr_q)) >= u_dut.line_count || u_dut.valid_q[e]);
          i_not_yet_held :
          assert (PTR_W'(ENTRY_W'(e - u_dut.set_ptr_q))
              >= PTR_W'(u_dut.alloc_ptr_q - u_dut.set_ptr_q) || !u_dut.has_set_q[e]);
        end
        if (rst_n && u_dut.has_set_q[e]) begin
          i_held_in_table : assert (PTR_W'(ENTRY_W'(e - u_dut.free_ptr_q)) < u_dut.line_count);
          i_held_live : assert (u_dut.valid_q[e] && !u_dut.done_q[e]);
          i_held_owner :
          assert (u_dut.set_busy_q[u_dut.set_sel_q[e]]
              && u_dut.set_owner_q[u_dut.set_sel_q[e]] == ENTRY_W'(e));
        end
      end
    end

    for (genvar k = 0; k < 2; k++) begin : g_set
      always_ff @(posedge clk) begin
        if (rst_n && u_dut.set_busy_q[k]) begin
          i_busy_held :
          assert (u_dut.has_set_q[u_dut.set_owner_q[k]]
              && u_dut.set_sel_q[u_dut.set_owner_q[k]] == 1'(k));
        end
      end
    end
  end

  // Lines produce output strictly in order
  typedef logic [LSAMPLE_W-1:0] lsample_t;

  logic                       mid_line;
  lsample_t                   holdoff;
  lsample_t     [ENTRIES-1:0] age;
  lsample_t     [ENTRIES-1:0] span;
  logic         [ENTRIES-1:0] after_out;
  logic         [ENTRIES-1:0] next_after_out;
  logic         [  PTR_W-1:0] out_lines;
  logic         [ENTRY_W-1:0] newest;

  kdb_out_tag_t               last_tag;

  // Last period issued
  assign last_tag  = period.start ? period.tag : prev_tag_q;
  assign mid_line  = last_tag.valid && !last_tag.last;
  assign holdoff   = lsample_t'(holdoff_q);
  assign out_lines = PTR_W'(u_dut.alloc_ptr_q - u_dut.out_ptr_q);
  assign newest    = ENTRY_W'(u_dut.alloc_ptr_q - 1'b1);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      age[e] = u_dut.sample_q - u_dut.base_q[e];
      span[e] = u_dut.drop_q[e] ? lsample_t'(1) : lsample_t'(u_dut.last_n_q[e]) + 1'b1;
      after_out[e] = PTR_W'(ENTRY_W'(e - u_dut.out_ptr_q)) < out_lines;
      next_after_out[e] = PTR_W'(ENTRY_W'(e - u_dut.out_ptr_q)) + 1'b1 < out_lines;
    end
  end

  if (PART == 0 || PART == 2) begin : g_order
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_one_line_out : assert (!out_first || prev_tag_q.last);
        a_entry_order :
        assert (!out_first || period.tag.entry == 3'(ENTRY_W'(prev_tag_q.entry + 1'b1)));
        a_n_step :
        assert (!out_next || (prev_tag_q.valid && !prev_tag_q.last
            && prev_tag_q.entry == period.tag.entry && period.tag.n == prev_tag_q.n + 1'b1));
        // Invariants
        i_gap : assert (u_dut.gap_q >= 4'd1 && u_dut.gap_q <= 4'(MIN_PERIOD));
        i_out_range : assert (out_lines <= u_dut.line_count);
        i_pipe_m :
        assert (!(u_dut.gap_q >= 4'd2 && !u_dut.stale_q[1]) || u_dut.head_m_q == age[u_dut.head]);
        i_pipe_n :
        assert (!(u_dut.gap_q >= 4'd3 && u_dut.stale_q == '0) || u_dut.head_n_q == $signed(
            {1'b0, u_dut.head_m_q}
        ) - $signed(
            (LSAMPLE_W + 1)'(holdoff_q)
        ));
        i_run_acq :
        assert (!u_dut.running_q || (after_out[newest] ? u_dut.running_acq_q == age[newest]
            : (u_dut.running_acq_q >= lsample_t'(u_dut.desc_q[newest].depth) || u_dut.drop_q[newest])));
        i_queue_depth :
        assert ((queue_count == '0 || (int'(u_dut.u_desc_queue.entry_q[0].depth) >= DEPTH_MIN
            && int'(u_dut.u_desc_queue.entry_q[0].depth) <= DEPTH_MAX))
            && (queue_count != 2'd2 || (int'(u_dut.u_desc_queue.entry_q[1].depth) >= DEPTH_MIN
            && int'(u_dut.u_desc_queue.entry_q[1].depth) <= DEPTH_MAX)));
        i_run_line :
        assert (!u_dut.running_q || ((!u_dut.drop_q[newest] || u_dut.done_q[newest])
            && int'(u_dut.last_n_q[newest]) == int'(u_dut.desc_q[newest].depth) - 1));
        i_stale :
        assert (u_dut.stale_q != 2'b10 && (u_dut.stale_q != 2'b11 || u_dut.gap_q == 4'd1
            || out_lines == '0 || age[u_dut.head] <= lsample_t'(1)) && (u_dut.stale_q != 2'b01
            || u_dut.gap_q == 4'd2 || out_lines == '0 || age[u_dut.head] <= lsample_t'(2)));
        i_tag_entry : assert (int'(prev_tag_q.entry) < ENTRIES && int'(period.tag.entry) < ENTRIES);
        i_start : assert (period.start == (u_dut.gap_q == 4'd1));
        i_mid :
        assert (!mid_line || (ENTRY_W'(last_tag.entry) == u_dut.head && out_lines != '0 && u_dut.stale_q == '0
            && !u_dut.drop_q[u_dut.head] && age[u_dut.head] == holdoff + lsample_t'(last_tag.n) + 1'b1
            && last_tag.n < u_dut.last_n_q[u_dut.head]));
        i_after_last :
        assert (!(last_tag.valid && last_tag.last)
            || u_dut.head == ENTRY_W'(last_tag.entry + 1'b1));
        i_newest_closed :
        assert (u_dut.running_q || !after_out[newest] || age[newest] >= span[newest]);
      end
    end

    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      localparam int NEXT = (e + 1) % ENTRIES;

      always_ff @(posedge clk) begin
        if (rst_n && after_out[e]) begin
          i_live : assert (u_dut.valid_q[e] && !u_dut.done_q[e]);
          i_waiting : assert ((mid_line && ENTRY_W'(e) == u_dut.head) || age[e] <= holdoff);
        end
        if (rst_n && PTR_W'(ENTRY_W'(e - u_dut.free_ptr_q)) < PTR_W'(u_dut.out_ptr_q - u_dut.free_ptr_q))
        begin
          i_passed : assert (u_dut.valid_q[e] && u_dut.done_q[e]);
        end
        if (rst_n && PTR_W'(ENTRY_W'(e - u_dut.free_ptr_q)) < u_dut.line_count) begin
          i_depth :
          assert (int'(u_dut.desc_q[e].depth) >= DEPTH_MIN
              && int'(u_dut.desc_q[e].depth) <= DEPTH_MAX);
          i_last_n :
          assert (int'(u_dut.last_n_q[e]) < int'(u_dut.desc_q[e].depth)
              && int'(u_dut.last_n_q[e]) >= DEPTH_MIN - 1);
        end
        if (rst_n && after_out[e] && next_after_out[e]) begin
          i_spacing : assert ((LSAMPLE_W + 1)'(age[e]) >= (LSAMPLE_W + 1)'(age[NEXT]) + span[e]);
        end
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_commit : cover (u_dut.commit);
      c_pop : cover (u_dut.pop);
      c_set_assign : cover (u_dut.set_assign);
      c_set_skip : cover (u_dut.set_skip);
      c_drop_release : cover (u_dut.drop_line && u_dut.set_release != '0);
      c_handover : cover (u_dut.set_assign && u_dut.drop_q[ENTRY_W'(u_dut.set_idx-1'b1)]);
      c_two_lines : cover (u_dut.line_count == PTR_W'(2));
      c_set_done : cover (u_dut.setup_done);
      c_period : cover (period.start && u_dut.line_count != '0);
    end
  end

endmodule
