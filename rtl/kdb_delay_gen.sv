// Delay generator

module kdb_delay_gen
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter type req_t = kdb_tap_req_t,
    localparam int LANES = CFG.channels * CFG.beams / SLOTS
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic        [         RING_AW-1:0] holdoff_i,
    input  kdb_period_t                        period_i,
    input  kdb_line_t   [CFG.line_entries-1:0] line_tab_i,
    input  kdb_ctx_wr_t                        ctx_wr_i,
    output kdb_slot_t                          slot_o,
    output req_t                               req_o     [LANES],
    output kdb_evt_t                           evt_o
);

  localparam int STEP_W = E_W + 2;
  localparam int POS_EXT_W = POS_W + 2;
  localparam int BEAMS = CFG.beams;
  localparam int BEAM_IDX_W = BEAMS > 1 ? $clog2(BEAMS) : 1;
  localparam int WINDOW_LO = RING_SAMPLES - GUARD_TOP;
  localparam int WINDOW_HI = GUARD_TOP;
  // Engine stages to the request and to the position sum, set by its window division
  localparam int OUT_STAGE = 10;
  localparam int POS_STAGE = 8;

  typedef logic signed [POS_EXT_W-1:0] pos_t;

  typedef struct packed {
    pos_t base;
    pos_t low_rel;
    pos_t high_rel;
    pos_t low;
    pos_t high;
  } bounds_t;

  // Period command capture
  logic                         p1_start;
  kdb_out_tag_t                 p1_tag;
  logic         [LSAMPLE_W-1:0] p1_m;
  logic                         p1_set;
  logic         [  RING_AW-1:0] p1_line_base;
  logic         [LSAMPLE_W-1:0] p1_own_end;
  logic                         p1_own_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_start <= 1'b0;
    end else begin
      p1_start <= period_i.start;
    end
  end

  always_ff @(posedge clk) begin
    if (period_i.start) begin
      p1_tag       <= period_i.tag;
      p1_m         <= period_i.m;
      p1_set       <= period_i.set_sel;
      p1_line_base <= period_i.line_base;
      p1_own_end   <= period_i.own_end;
      p1_own_open  <= period_i.own_open;
    end
  end

  // Common terms of the period
  logic                         p2_start;
  kdb_out_tag_t                 p2_tag;
  logic                         p2_set;
  logic         [  RING_AW-1:0] p2_line_base;
  logic         [LSAMPLE_W-1:0] p2_own_end;
  logic                         p2_own_open;
  logic signed  [   STEP_W-1:0] p2_common;
  pos_t                         p2_base      [BEAMS];
  pos_t                         p2_min;
  pos_t                         p2_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_start <= 1'b0;
    end else begin
      p2_start <= p1_start;
    end
  end

  always_ff @(posedge clk) begin
    p2_tag       <= p1_tag;
    p2_set       <= p1_set;
    p2_line_base <= p1_line_base;
    p2_own_end   <= p1_own_end;
    p2_own_open  <= p1_own_open;
    // X grows by 16384 (2n - 1) from output n - 1 to output n
    p2_common    <= (STEP_W'(p1_tag.n) <<< 15) - STEP_W'(16384);
    for (int b = 0; b < BEAMS; b++) begin
      p2_base[b] <= POS_EXT_W'($signed(line_tab_i[p1_tag.entry].t_start[b])) +
          (POS_EXT_W'(p1_tag.n) <<< 3);
    end
    p2_min <= (POS_EXT_W'(p1_m) - POS_EXT_W'(WINDOW_LO)) <<< POS_FRAC;
    p2_max <= ((POS_EXT_W'(p1_m) - POS_EXT_W'(WINDOW_HI)) <<< POS_FRAC) + POS_EXT_W'(15);
  end

  // Run register, loaded once per period and walked over the eight slots
  logic                         run_active;
  logic         [   SLOT_W-1:0] run_slot;
  logic                         run_go;
  logic                         run_set;
  kdb_out_tag_t                 run_tag;
  logic         [  RING_AW-1:0] run_line_base;
  logic         [LSAMPLE_W-1:0] run_own_end;
  logic                         run_own_open;
  logic signed  [   STEP_W-1:0] run_common;
  bounds_t                      run_bounds    [BEAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active <= 1'b0;
      run_slot   <= '0;
    end else if (p2_start) begin
      run_active <= 1'b1;
      run_slot   <= '0;
    end else if (run_active) begin
      run_slot <= run_slot + 1'b1;
      if (run_slot == SLOT_W'(SLOTS - 1)) begin
        run_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p2_start) begin
      run_go        <= p2_tag.valid && !p2_tag.drop;
      run_set       <= p2_set;
      run_tag       <= p2_tag;
      run_line_base <= p2_line_base;
      run_own_end   <= p2_own_end;
      run_own_open  <= p2_own_open;
      run_common    <= p2_common;
      for (int b = 0; b < BEAMS; b++) begin
        run_bounds[b].base <= p2_base[b];
        run_bounds[b].low_rel <= p2_min - p2_base[b];
        run_bounds[b].high_rel <= p2_max - p2_base[b];
        run_bounds[b].low <= p2_min;
        run_bounds[b].high <= p2_max;
      end
    end
  end

  // Slot sideband along the engine pipeline
  logic                         visit;
  logic        [BEAM_IDX_W-1:0] visit_beam;
  logic                         step_first;
  logic signed [    STEP_W-1:0] step_common;
  logic        [     IDX_W-1:0] step_n;
  bounds_t                      bounds_q    [1:POS_STAGE];
  kdb_slot_t                    slot_q      [1:OUT_STAGE];

  assign visit      = run_active && run_go;
  assign visit_beam = BEAM_IDX_W'(run_slot & SLOT_W'(BEAMS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= OUT_STAGE; k++) slot_q[k] <= '0;
    end else begin
      slot_q[1].valid     <= run_active;
      slot_q[1].slot      <= run_slot;
      slot_q[1].tag       <= run_tag;
      slot_q[1].line_base <= run_line_base;
      slot_q[1].own_end   <= run_own_end;
      slot_q[1].own_open  <= run_own_open;
      for (int k = 1; k < OUT_STAGE; k++) slot_q[k+1] <= slot_q[k];
    end
  end

  always_ff @(posedge clk) begin
    step_first  <= run_tag.first;
    step_common <= run_common;
    step_n      <= run_tag.n;
    bounds_q[1] <= run_bounds[visit_beam];
    for (int k = 1; k < POS_STAGE; k++) bounds_q[k+1] <= bounds_q[k];
  end

  assign slot_o = slot_q[OUT_STAGE];

  // Context writes, registered once before the fan-out to the lanes
  kdb_ctx_wr_t ctx_wr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_q <= '0;
    end else begin
      ctx_wr_q <= ctx_wr_i;
    end
  end

  // Lanes
  logic [LANES-1:0] lane_clamp;

  for (genvar e = 0; e < LANES; e++) begin : g_lane
    kdb_delay_engine #(
        .req_t(req_t)
    ) u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .ctx_we_i     (ctx_wr_q.valid && ctx_wr_q.lane == 5'(e)),
        .ctx_set_i    (ctx_wr_q.set_sel),
        .ctx_slot_i   (ctx_wr_q.slot),
        .ctx_data_i   (ctx_wr_q.data),
        .visit_i      (visit),
        .visit_slot_i (run_slot),
        .visit_set_i  (run_set),
        .step_first_i (step_first),
        .step_common_i(step_common),
        .step_n_i     (step_n),
        .pos_base_i   (bounds_q[POS_STAGE].base),
        .pos_lo_i     (bounds_q[POS_STAGE].low_rel),
        .pos_hi_i     (bounds_q[POS_STAGE].high_rel),
        .pos_min_i    (bounds_q[POS_STAGE].low),
        .pos_max_i    (bounds_q[POS_STAGE].high),
        .req_o        (req_o[e]),
        .clamp_o      (lane_clamp[e])
    );
  end

  // Clamp event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o                  <= '0;
      evt_o.flag[FLAG_CLAMP] <= |lane_clamp;
    end
  end

`ifndef SYNTHESIS
  // Cycles since the last period start
  logic [4:0] since_start;
  logic [IDX_W-1:0] last_n;
  logic last_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 5'd31;
      last_ok     <= 1'b0;
      last_n      <= '0;
    end else begin
      if (period_i.start) begin
        since_start <= 5'd1;
      end else if (since_start != 5'd31) begin
        since_start <= since_start + 1'b1;
      end
      if (period_i.start && period_i.tag.valid && !period_i.tag.drop) begin
        last_ok <= 1'b1;
        last_n  <= period_i.tag.n;
      end
    end
  end


  a_period_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_i.start |-> since_start >= 5'(MIN_PERIOD))
  else $error("period start %0d cycles after the previous one", since_start);

  a_output_index :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_i.start && period_i.tag.valid && !period_i.tag.drop |->
      period_i.m == LSAMPLE_W'(period_i.tag.n) + LSAMPLE_W'(holdoff_i))
  else $error("output %0d not in the period of line sample n + L", period_i.tag.n);

  a_consecutive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_i.start && period_i.tag.valid && !period_i.tag.drop && !period_i.tag.first |->
      last_ok && period_i.tag.n == last_n + 1'b1)
  else $error("output index %0d does not follow %0d", period_i.tag.n, last_n);

  a_first_at_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      period_i.start && period_i.tag.valid && period_i.tag.first |-> period_i.tag.n == '0)
  else $error("first output of a line with a nonzero index");

  a_slot_walk :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      slot_o.valid && slot_o.slot != SLOT_W'(SLOTS - 1) |=>
      slot_o.valid && slot_o.slot == $past(
      slot_o.slot
  ) + 1'b1)
  else $error("lane slots not consecutive");

  a_slot_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(slot_o.valid) |-> slot_o.slot == '0)
  else $error("lane slots did not start at slot 0");

  a_req_with_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      req_o[0].valid |-> slot_o.valid && slot_o.tag.valid && !slot_o.tag.drop)
  else $error("request outside an output slot");
`endif

endmodule
