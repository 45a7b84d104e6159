// Color-flow axial window

module kdb_cf_autocorr_window
  import kdb_cf_pkg::*;
#(
    parameter  type tag_t  = kdb_cf_tag_t,
    parameter  type corr_t = kdb_cf_corr_t,
    localparam int  PARTS  = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    gate_valid_i,
    input  logic        [PARTS-1:0] gate_take_i,
    input  logic        [PARTS-1:0] gate_start_i,
    input  logic signed [  R_W-1:0] gate_r0_i,
    input  logic signed [  R_W-1:0] gate_re_i,
    input  logic signed [  R_W-1:0] gate_im_i,
    input  tag_t                    gate_tag_i,
    output corr_t                   corr_o,
    output logic                    busy_o
);

  localparam int TAIL_MAX = WINDOW_MAX / 2;
  localparam int TAIL_W = $clog2(TAIL_MAX + 1);
  localparam int INDEX_W = $clog2(WINDOW_MAX + 1);
  localparam int OLDEST_W = $clog2(WINDOW_MAX);
  localparam int TAG_INDEX_W = $clog2(TAIL_MAX);

  localparam int HALF_W = R_W / 2;
  localparam int PART_R0 = 0;
  localparam int PART_RE = 1;
  localparam int PART_IM = 2;

  localparam int QUARTER_W = HALF_W / 2;

  typedef logic signed [R_W-1:0] sum_t;
  typedef logic [HALF_W-1:0] half_t;

  // Add two halves with a carry-select upper quarter, returning the carry out
  // Built as ripple chains behind the wide zero selects, these adds missed
  // the clock in some runs.
  function automatic logic [HALF_W:0] carry_select(half_t a, half_t b, logic carry_in);
    logic [QUARTER_W:0] low;
    logic [QUARTER_W:0] high_no_carry;
    logic [QUARTER_W:0] high_carry;
    low = {1'b0, a[QUARTER_W-1:0]} + {1'b0, b[QUARTER_W-1:0]} + (QUARTER_W + 1)'(carry_in);
    high_no_carry = {1'b0, a[HALF_W-1:QUARTER_W]} + {1'b0, b[HALF_W-1:QUARTER_W]};
    high_carry = {1'b0, a[HALF_W-1:QUARTER_W]} + {1'b0, b[HALF_W-1:QUARTER_W]}
        + (QUARTER_W + 1)'(1);
    return {low[QUARTER_W] ? high_carry : high_no_carry, low[QUARTER_W-1:0]};
  endfunction

  // Window of the line, taken from its first gate
  logic [W_W-1:0] window_q;
  logic [W_W-1:0] window;
  logic [TAIL_W-1:0] tail;
  logic [OLDEST_W-1:0] oldest_q;
  logic [TAG_INDEX_W-1:0] tag_index;
  logic line_start;

  assign line_start = gate_valid_i && gate_tag_i.line_first;
  assign window = line_start ? gate_tag_i.window : window_q;
  assign tail = TAIL_W'(window >> 1);

  // Index the tag a tail behind
  // The index is exactly as wide as the kept tags, so a tail of zero wraps
  // to an entry that the output mux never selects.
  assign tag_index = TAG_INDEX_W'(tail - 1'b1);

  // Register the oldest position with the window
  // The oldest gate is dropped only after the line's first gate, so its
  // position can come from the register of the line's window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= W_W'(1);
      oldest_q <= '0;
    end else if (line_start) begin
      window_q <= gate_tag_i.window;
      oldest_q <= OLDEST_W'(gate_tag_i.window - 1'b1);
    end
  end

  // Step through the line's tail after its last gate
  // A tail step is a gate with zero sums. Steps come at most every second
  // cycle, because the window sum takes two cycles to update.
  logic [TAIL_W-1:0] tail_left_q;
  logic tail_wait_q;
  logic tail_step;
  logic step;

  assign tail_step = tail_left_q != '0 && !tail_wait_q;
  assign step = gate_valid_i || tail_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_left_q <= '0;
      tail_wait_q <= 1'b0;
    end else if (gate_valid_i && gate_tag_i.line_last) begin
      tail_left_q <= tail;
      tail_wait_q <= 1'b1;
    end else if (tail_left_q != '0) begin
      tail_wait_q <= !tail_wait_q;
      if (tail_step) begin
        tail_left_q <= tail_left_q - 1'b1;
      end
    end
  end

  // Keep the last gates of the line
  sum_t [WINDOW_MAX-1:0] r0_q;
  sum_t [WINDOW_MAX-1:0] re_q;
  sum_t [WINDOW_MAX-1:0] im_q;
  logic [WINDOW_MAX-1:0] present_q;
  tag_t [TAIL_MAX-1:0] tag_q;
  logic [INDEX_W-1:0] steps_q;
  logic [COUNT_W-1:0] count_q;
  sum_t [PARTS-1:0] gate_value;
  sum_t [PARTS-1:0] new_value;
  sum_t [PARTS-1:0] old_value;
  logic old_present;
  logic old_present_q;
  sum_t old_r0_q;
  sum_t old_re_q;
  sum_t old_im_q;
  logic [INDEX_W-1:0] steps;
  logic [COUNT_W-1:0] count;

  sum_t [PARTS-1:0] old_value_q;
  (* keep *) logic [PARTS-1:0] old_present_copy_q;

  assign gate_value  = {gate_im_i, gate_re_i, gate_r0_i};
  assign old_value_q = {old_im_q, old_re_q, old_r0_q};

  // Drop the gate leaving the window, none before the line's first gate
  assign old_present = !line_start && old_present_q;

  // Zero the low halves on the copies of the valid and line start
  // A single valid drove the zero selects of all 192 low bits ahead of the
  // subtract, so each part takes its own copies. The high halves are only
  // registered in the first cycle and use the shared flags.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      new_value[part][R_W-1:HALF_W] = gate_valid_i ? gate_value[part][R_W-1:HALF_W] : '0;
      new_value[part][HALF_W-1:0] = gate_take_i[part] ? gate_value[part][HALF_W-1:0] : '0;
      old_value[part][R_W-1:HALF_W] = old_present ? old_value_q[part][R_W-1:HALF_W] : '0;
      old_value[part][HALF_W-1:0] = old_present_copy_q[part] && !gate_start_i[part]
          ? old_value_q[part][HALF_W-1:0] : '0;
    end
  end

  assign steps = line_start ? '0 : steps_q;
  assign count = (line_start ? '0 : count_q) + COUNT_W'(gate_valid_i) - COUNT_W'(old_present);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
      steps_q   <= '0;
      count_q   <= '0;
    end else if (step) begin
      present_q <= {line_start ? '0 : present_q[WINDOW_MAX-2:0], gate_valid_i};
      steps_q   <= steps == INDEX_W'(WINDOW_MAX) ? steps : steps + 1'b1;
      count_q   <= count;
    end
  end

  // Select the oldest gate a cycle ahead
  // Steps are never in consecutive cycles, so the kept gates and the oldest
  // position seen in the cycle before a step are those of the step itself.
  // This keeps the eight-way select out of the stage of the subtract.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_present_q      <= 1'b0;
      old_present_copy_q <= '0;
    end else begin
      old_present_q      <= present_q[oldest_q];
      old_present_copy_q <= {PARTS{present_q[oldest_q]}};
    end
  end

  always_ff @(posedge clk) begin
    old_r0_q <= r0_q[oldest_q];
    old_re_q <= re_q[oldest_q];
    old_im_q <= im_q[oldest_q];
  end

  always_ff @(posedge clk) begin
    if (step) begin
      r0_q  <= {r0_q[WINDOW_MAX-2:0], new_value[PART_R0]};
      re_q  <= {re_q[WINDOW_MAX-2:0], new_value[PART_RE]};
      im_q  <= {im_q[WINDOW_MAX-2:0], new_value[PART_IM]};
      tag_q <= {tag_q[TAIL_MAX-2:0], gate_tag_i};
    end
  end

  // Form the change of the window sum, the low half first
  // A 64-bit add in one stage missed the clock in some runs, so each add of the
  // window is split into halves a stage apart. The high halves of the change
  // and of the sum take the cycle after their low halves, which is free
  // because steps are never in consecutive cycles.
  logic emit_q;
  logic start_q;
  logic step_q;
  logic [COUNT_W-1:0] out_count_q;
  tag_t out_tag_q;
  half_t [PARTS-1:0] diff_low_q;
  logic [PARTS-1:0] diff_carry_q;
  half_t [PARTS-1:0] new_high_q;
  half_t [PARTS-1:0] old_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
      emit_q <= 1'b0;
    end else begin
      step_q <= step;
      emit_q <= step && steps >= INDEX_W'(tail);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      start_q     <= line_start;
      out_count_q <= count;
      out_tag_q   <= tail == '0 ? gate_tag_i : tag_q[tag_index];
      for (int part = 0; part < PARTS; part++) begin
        {diff_carry_q[part], diff_low_q[part]} <= carry_select(
            new_value[part][HALF_W-1:0], ~old_value[part][HALF_W-1:0], 1'b1
        );
        new_high_q[part] <= new_value[part][R_W-1:HALF_W];
        old_high_q[part] <= old_value[part][R_W-1:HALF_W];
      end
    end
  end

  // Add the high half of the change and the low half of the sum
  logic emit_high_q;
  logic start_high_q;
  logic step_high_q;
  logic [COUNT_W-1:0] high_count_q;
  tag_t high_tag_q;
  half_t [PARTS-1:0] diff_high_q;
  half_t [PARTS-1:0] sum_low_q;
  logic [PARTS-1:0] sum_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_high_q <= 1'b0;
      emit_high_q <= 1'b0;
    end else begin
      step_high_q <= step_q;
      emit_high_q <= emit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q) begin
      start_high_q <= start_q;
      high_count_q <= out_count_q;
      high_tag_q   <= out_tag_q;
      for (int part = 0; part < PARTS; part++) begin
        diff_high_q[part] <= HALF_W'(carry_select(
            new_high_q[part], ~old_high_q[part], diff_carry_q[part]
        ));
        {sum_carry_q[part], sum_low_q[part]} <= carry_select(
            start_q ? half_t'(0) : sum_low_q[part], diff_low_q[part], 1'b0
        );
      end
    end
  end

  // Add the high half of the sum
  logic valid_q;
  logic [COUNT_W-1:0] sum_count_q;
  tag_t sum_tag_q;
  half_t [PARTS-1:0] sum_high_q;
  sum_t sum_r0;
  sum_t sum_re;
  sum_t sum_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= emit_high_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step_high_q) begin
      sum_count_q <= high_count_q;
      sum_tag_q   <= high_tag_q;
      for (int part = 0; part < PARTS; part++) begin
        sum_high_q[part] <= HALF_W'(carry_select(start_high_q ? half_t'(0) : sum_high_q[part],
                                                 diff_high_q[part], sum_carry_q[part]));
      end
    end
  end

  // The low halves hold until the next step's second cycle, after the output
  assign sum_r0 = {sum_high_q[PART_R0], sum_low_q[PART_R0]};
  assign sum_re = {sum_high_q[PART_RE], sum_low_q[PART_RE]};
  assign sum_im = {sum_high_q[PART_IM], sum_low_q[PART_IM]};

  always_comb begin
    corr_o       = '0;
    corr_o.valid = valid_q;
    corr_o.r0    = sum_r0;
    corr_o.r1_re = sum_re;
    corr_o.r1_im = sum_im;
    corr_o.count = sum_count_q;
    corr_o.tag   = sum_tag_q;
  end

  assign busy_o = tail_left_q != '0 || step_q || step_high_q || valid_q;

`ifndef SYNTHESIS
  a_steps_apart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) step |=> !step)
  else $error("window steps in consecutive cycles");

  a_copies_equal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      gate_take_i == {PARTS{gate_valid_i}} && gate_start_i == {PARTS{line_start}}
      && old_present_copy_q == {PARTS{old_present_q}})
  else $error("copies of the valid, line start or oldest flag differ");

  a_oldest_current :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) step |-> old_present_q == present_q[oldest_q]
      && (!old_present_q || {old_r0_q, old_re_q, old_im_q} == {
      r0_q[oldest_q], re_q[oldest_q], im_q[oldest_q]
  }))
  else $error("oldest gate selected a cycle ahead differs from the current one");

  a_tail_not_overrun :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) gate_valid_i |-> tail_left_q == '0)
  else $error("gate arrived before the previous line's tail left");

  a_window_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      line_start |-> gate_tag_i.window != '0 && int'(gate_tag_i.window) <= WINDOW_MAX)
  else $error("window outside 1 to %0d", WINDOW_MAX);

  a_count_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      emit_q |-> out_count_q != '0 && out_count_q <= COUNT_W'(window_q))
  else $error("window gate count outside 1 to W");

  a_r0_positive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_q |-> !sum_r0[R_W-1])
  else $error("negative R0 window sum");
`endif

endmodule
