// Velocity, power and variance estimator

module kdb_cf_estimate
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG    = KDB_CF_CFG,
    parameter type         corr_t = kdb_cf_corr_t,
    parameter type         est_t  = kdb_cf_est_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  corr_t corr_i,
    output est_t  est_o,
    output logic  busy_o
);

  // Stage of each result, counted from corr_i
  localparam int NORM_STAGE = 4;
  localparam int CORDIC_LATENCY = CORDIC_STAGES + 1;
  localparam int CORDIC_STAGE = NORM_STAGE + CORDIC_LATENCY;
  localparam int LOG_LATENCY = 5;
  localparam int LOG_STAGE = 1 + LOG_LATENCY;
  localparam int LOG_X_STAGE = CORDIC_STAGE + LOG_LATENCY;
  localparam int POWER_STAGE = LOG_STAGE + 2;
  localparam int BELOW_STAGE = POWER_STAGE + 1;
  localparam int OFFSET_STAGE = LOG_STAGE + 2;
  localparam int VELOCITY_STAGE = CORDIC_STAGE + 1;
  localparam int SPREAD_STAGE = LOG_X_STAGE + 1;
  localparam int EXP_LATENCY = 4;
  localparam int RATIO_STAGE = SPREAD_STAGE + EXP_LATENCY;
  localparam int WORD_STAGE = RATIO_STAGE;

  // Cycles from a gate at corr_i to its beat at est_o
  localparam int LATENCY = WORD_STAGE + 1;

  // Widths
  localparam int GROUP_W = 16;
  localparam int GROUPS = R_W / GROUP_W;
  localparam int GROUP_INDEX_W = $clog2(GROUPS);
  localparam int LEAD_W = $clog2(GROUP_W);
  localparam int POSITION_W = $clog2(R_W);
  localparam int SHIFT_W = R_W + 1;
  localparam int NORM_W = NORM_MSB + 2;
  localparam int PRODUCT_W = N_W + COUNT_W;
  localparam int SPREAD_W = LOG_W + 3;
  localparam int OCTAVE_W = SPREAD_W - LOG_FRAC;
  localparam int EXP_SHIFT_W = $clog2(EXP_SHIFT_MAX + 1);
  localparam int RATIO_W = LOG_FRAC + 1;
  localparam int VARIANCE_DIFF_W = RATIO_W + 2;

  // Constants of the arithmetic
  localparam logic signed [SPREAD_W-1:0] POWER_OFFSET = SPREAD_W'(12 << LOG_FRAC);
  localparam logic signed [SPREAD_W-1:0] GAIN_LOG = SPREAD_W'(47162);
  localparam logic signed [SPREAD_W-1:0] NORM_OFFSET = SPREAD_W'(NORM_MSB << LOG_FRAC) + GAIN_LOG;
  localparam logic signed [OCTAVE_W-1:0] OCTAVE_MIN = -OCTAVE_W'(EXP_SHIFT_MAX);
  localparam logic [POWER_W-1:0] POWER_TOP = '1;
  localparam logic [VARIANCE_W-1:0] VARIANCE_TOP = '1;
  localparam logic [ANGLE_W-1:0] ANGLE_ROUND = ANGLE_W'(1) << (ANGLE_W - VELOCITY_W - 1);

  // Tag fields that ride to the output
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              slot_first;
    logic              slot_last;
    logic              ens_first;
    logic              ens_last;
    logic              fault;
  } side_t;

  // Highest set bit of a group
  function automatic logic [LEAD_W-1:0] leading_one(logic [GROUP_W-1:0] bits);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
      if (bits[bit_index]) position = LEAD_W'(bit_index);
    end
    return position;
  endfunction

  function automatic logic [R_W-1:0] magnitude(logic signed [R_W-1:0] value);
    return value < 0 ? R_W'(-value) : R_W'(value);
  endfunction

  // Valid pipeline
  logic [LATENCY:1] valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[LATENCY-1:1], corr_i.valid};
    end
  end

  assign busy_o = valid != '0;

  // Take the gate and its magnitudes
  logic signed [      R_W-1:0] re_1;
  logic signed [      R_W-1:0] im_1;
  logic        [      R_W-1:0] bits_1;
  logic        [      R_W-1:0] r0_1;
  logic                        r0_zero_1;
  logic        [PRODUCT_W-1:0] samples_1;
  logic        [      N_W-1:0] rows_1;
  logic        [      N_W-1:0] lags_1;
  side_t                       side_1;
  logic        [  POWER_W-1:0] threshold_1;

  always_ff @(posedge clk) begin
    re_1              <= corr_i.r1_re;
    im_1              <= corr_i.r1_im;
    bits_1            <= magnitude(corr_i.r1_re) | magnitude(corr_i.r1_im);
    r0_1              <= corr_i.r0;
    r0_zero_1         <= corr_i.r0 == '0;
    samples_1         <= PRODUCT_W'(corr_i.tag.rows) * PRODUCT_W'(corr_i.count);
    rows_1            <= corr_i.tag.rows;
    lags_1            <= corr_i.tag.rows - N_W'(1);
    side_1.slot       <= corr_i.tag.slot;
    side_1.slot_first <= corr_i.tag.line_first;
    side_1.slot_last  <= corr_i.tag.line_last;
    side_1.ens_first  <= corr_i.tag.ens_first;
    side_1.ens_last   <= corr_i.tag.ens_last;
    side_1.fault      <= corr_i.tag.fault;
    threshold_1       <= corr_i.tag.threshold;
  end

  // Find the leading one of every group of R1's bits
  logic signed [   R_W-1:0]             re_2;
  logic signed [   R_W-1:0]             im_2;
  logic        [GROUPS-1:0]             nonzero_2;
  logic        [GROUPS-1:0][LEAD_W-1:0] lead_2;

  always_ff @(posedge clk) begin
    re_2 <= re_1;
    im_2 <= im_1;
    for (int group = 0; group < GROUPS; group++) begin
      nonzero_2[group] <= |bits_1[group*GROUP_W+:GROUP_W];
      lead_2[group]    <= leading_one(bits_1[group*GROUP_W+:GROUP_W]);
    end
  end

  // Shift R1 by whole groups toward the top
  logic        [GROUP_INDEX_W-1:0] top_group;
  logic signed [      SHIFT_W-1:0] re_wide;
  logic signed [      SHIFT_W-1:0] im_wide;
  logic signed [      SHIFT_W-1:0] re_3;
  logic signed [      SHIFT_W-1:0] im_3;
  logic        [       LEAD_W-1:0] fine_3;
  logic        [   POSITION_W-1:0] position_3;
  logic                            r1_zero_3;

  always_comb begin
    top_group = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (nonzero_2[group]) top_group = GROUP_INDEX_W'(group);
    end
  end

  assign re_wide = SHIFT_W'(re_2);
  assign im_wide = SHIFT_W'(im_2);

  always_ff @(posedge clk) begin
    re_3       <= re_wide <<< (GROUP_W * (GROUPS - 1 - int'(top_group)));
    im_3       <= im_wide <<< (GROUP_W * (GROUPS - 1 - int'(top_group)));
    fine_3     <= ~lead_2[top_group];
    position_3 <= {top_group, lead_2[top_group]};
    r1_zero_3  <= nonzero_2 == '0;
  end

  // Finish the shift and keep the top 31 bits
  logic signed [NORM_W-1:0] x0_4;
  logic signed [NORM_W-1:0] y0_4;

  always_ff @(posedge clk) begin
    x0_4 <= NORM_W'((re_3 <<< fine_3) >>> (SHIFT_W - NORM_W));
    y0_4 <= NORM_W'((im_3 <<< fine_3) >>> (SHIFT_W - NORM_W));
  end

  // Angle and magnitude of R1
  logic signed [CORDIC_W-1:0] cordic_x;
  logic        [ ANGLE_W-1:0] cordic_z;

  kdb_cf_cordic u_cordic (
      .clk          (clk),
      .stage_valid_i(valid[CORDIC_STAGE:NORM_STAGE+1]),
      .x_i          (x0_4),
      .y_i          (y0_4),
      .x_o          (cordic_x),
      .z_o          (cordic_z)
  );

  // Round the angle to the velocity
  logic [VELOCITY_W-1:0] velocity_v;

  always_ff @(posedge clk) begin
    velocity_v <= VELOCITY_W'((cordic_z + ANGLE_ROUND) >> (ANGLE_W - VELOCITY_W));
  end

  // Logarithms of R0, M·c_g, M and M - 1
  logic [LOG_W-1:0] log_r0;
  logic [LOG_W-1:0] log_samples;
  logic [LOG_W-1:0] log_rows;
  logic [LOG_W-1:0] log_lags;
  logic [LOG_W-1:0] log_x;

  kdb_cf_log2 #(
      .VALUE_W(R_W)
  ) u_log_r0 (
      .clk          (clk),
      .stage_valid_i(valid[LOG_STAGE:2]),
      .value_i      (r0_1),
      .log_o        (log_r0)
  );

  kdb_cf_log2 #(
      .VALUE_W(PRODUCT_W)
  ) u_log_samples (
      .clk          (clk),
      .stage_valid_i(valid[LOG_STAGE:2]),
      .value_i      (samples_1),
      .log_o        (log_samples)
  );

  kdb_cf_log2 #(
      .VALUE_W(N_W)
  ) u_log_rows (
      .clk          (clk),
      .stage_valid_i(valid[LOG_STAGE:2]),
      .value_i      (rows_1),
      .log_o        (log_rows)
  );

  kdb_cf_log2 #(
      .VALUE_W(N_W)
  ) u_log_lags (
      .clk          (clk),
      .stage_valid_i(valid[LOG_STAGE:2]),
      .value_i      (lags_1),
      .log_o        (log_lags)
  );

  kdb_cf_log2 #(
      .VALUE_W(CORDIC_W)
  ) u_log_x (
      .clk          (clk),
      .stage_valid_i(valid[LOG_X_STAGE:CORDIC_STAGE+1]),
      .value_i      (cordic_x),
      .log_o        (log_x)
  );

  // Delay the side fields and the early results to where they are used
  logic                   r0_zero_out;
  logic                   r1_zero_out;
  logic  [POSITION_W-1:0] position_log;
  side_t                  side_out;
  logic  [   POWER_W-1:0] threshold_power;

  kdb_cf_delay #(
      .WIDTH(1),
      .DEPTH(WORD_STAGE - 1)
  ) u_r0_zero_delay (
      .clk   (clk),
      .data_i(r0_zero_1),
      .data_o(r0_zero_out)
  );

  kdb_cf_delay #(
      .WIDTH(1),
      .DEPTH(WORD_STAGE - 3)
  ) u_r1_zero_delay (
      .clk   (clk),
      .data_i(r1_zero_3),
      .data_o(r1_zero_out)
  );

  kdb_cf_delay #(
      .WIDTH(POSITION_W),
      .DEPTH(LOG_STAGE - 3)
  ) u_position_delay (
      .clk   (clk),
      .data_i(position_3),
      .data_o(position_log)
  );

  kdb_cf_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(WORD_STAGE - 1)
  ) u_side_delay (
      .clk   (clk),
      .data_i(side_1),
      .data_o(side_out)
  );

  kdb_cf_delay #(
      .WIDTH(POWER_W),
      .DEPTH(POWER_STAGE - 1)
  ) u_threshold_delay (
      .clk   (clk),
      .data_i(threshold_1),
      .data_o(threshold_power)
  );

  // Power above the mean sample scale, with the zero rule
  logic signed [SPREAD_W-1:0] power_log_p;
  logic signed [SPREAD_W-1:0] power_sum;
  logic signed [SPREAD_W-1:0] power_scaled;
  logic                       r0_zero_power;
  logic        [ POWER_W-1:0] power_p;
  logic                       below_b;

  kdb_cf_delay #(
      .WIDTH(1),
      .DEPTH(POWER_STAGE - 2)
  ) u_r0_zero_power_delay (
      .clk   (clk),
      .data_i(r0_zero_1),
      .data_o(r0_zero_power)
  );

  always_ff @(posedge clk) begin
    power_log_p <= SPREAD_W'(log_r0) - SPREAD_W'(log_samples) - POWER_OFFSET;
  end

  assign power_sum    = power_log_p + SPREAD_W'(32);
  assign power_scaled = power_sum >>> 6;

  always_ff @(posedge clk) begin
    if (r0_zero_power || power_log_p <= 0) begin
      power_p <= '0;
    end else if (power_scaled > SPREAD_W'(POWER_TOP)) begin
      power_p <= POWER_TOP;
    end else begin
      power_p <= power_scaled[POWER_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    below_b <= power_p < threshold_power;
  end

  // Collect every term of the variance spread but log2(x)
  logic signed [SPREAD_W-1:0] rows_ratio_o;
  logic signed [SPREAD_W-1:0] scale_o;
  logic signed [SPREAD_W-1:0] offset_o;
  logic signed [SPREAD_W-1:0] offset_spread;

  always_ff @(posedge clk) begin
    rows_ratio_o <= SPREAD_W'(log_rows) - SPREAD_W'(log_lags);
    scale_o      <= (SPREAD_W'(position_log) <<< LOG_FRAC) - NORM_OFFSET - SPREAD_W'(log_r0);
  end

  always_ff @(posedge clk) begin
    offset_o <= rows_ratio_o + scale_o;
  end

  kdb_cf_delay #(
      .WIDTH(SPREAD_W),
      .DEPTH(LOG_X_STAGE - OFFSET_STAGE)
  ) u_offset_delay (
      .clk   (clk),
      .data_i(offset_o),
      .data_o(offset_spread)
  );

  // Spread d and its octave
  logic signed [   SPREAD_W-1:0] spread;
  logic signed [   OCTAVE_W-1:0] octave;
  logic        [   LOG_FRAC-1:0] fraction_s;
  logic        [EXP_SHIFT_W-1:0] shift_s;
  logic                          spread_high_s;
  logic                          spread_low_s;

  assign spread = SPREAD_W'(log_x) + offset_spread;
  assign octave = spread[SPREAD_W-1:LOG_FRAC];

  always_ff @(posedge clk) begin
    fraction_s    <= spread[LOG_FRAC-1:0];
    shift_s       <= EXP_SHIFT_W'(-octave);
    spread_high_s <= spread >= 0;
    spread_low_s  <= octave < OCTAVE_MIN;
  end

  // Ratio of the lag-one to the lag-zero power
  logic [RATIO_W-1:0] ratio;
  logic               spread_high_r;
  logic               spread_low_r;

  kdb_cf_exp2 u_exp2 (
      .clk          (clk),
      .stage_valid_i(valid[RATIO_STAGE:SPREAD_STAGE+1]),
      .fraction_i   (fraction_s),
      .shift_i      (shift_s),
      .ratio_o      (ratio)
  );

  kdb_cf_delay #(
      .WIDTH(2),
      .DEPTH(RATIO_STAGE - SPREAD_STAGE)
  ) u_spread_delay (
      .clk   (clk),
      .data_i({spread_high_s, spread_low_s}),
      .data_o({spread_high_r, spread_low_r})
  );

  // Delay velocity, power and the below flag to the output
  logic [VELOCITY_W-1:0] velocity_out;
  logic [   POWER_W-1:0] power_out;
  logic                  below_out;

  kdb_cf_delay #(
      .WIDTH(VELOCITY_W),
      .DEPTH(WORD_STAGE - VELOCITY_STAGE)
  ) u_velocity_delay (
      .clk   (clk),
      .data_i(velocity_v),
      .data_o(velocity_out)
  );

  kdb_cf_delay #(
      .WIDTH(POWER_W),
      .DEPTH(WORD_STAGE - POWER_STAGE)
  ) u_power_delay (
      .clk   (clk),
      .data_i(power_p),
      .data_o(power_out)
  );

  kdb_cf_delay #(
      .WIDTH(1),
      .DEPTH(WORD_STAGE - BELOW_STAGE)
  ) u_below_delay (
      .clk   (clk),
      .data_i(below_b),
      .data_o(below_out)
  );

  // Variance and the output word
  logic signed [VARIANCE_DIFF_W-1:0] variance_diff;
  logic        [     VARIANCE_W-1:0] variance;

  assign variance_diff = VARIANCE_DIFF_W'(1 << LOG_FRAC) - VARIANCE_DIFF_W'(ratio);

  always_comb begin
    if (r0_zero_out || spread_high_r) begin
      variance = '0;
    end else if (r1_zero_out || spread_low_r) begin
      variance = VARIANCE_TOP;
    end else if (variance_diff < 0) begin
      variance = '0;
    end else if (variance_diff > VARIANCE_DIFF_W'(VARIANCE_TOP)) begin
      variance = VARIANCE_TOP;
    end else begin
      variance = variance_diff[VARIANCE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    est_o.data.reserved <= '0;
    est_o.data.fault    <= side_out.fault;
    est_o.data.below    <= below_out;
    est_o.data.zero     <= r0_zero_out;
    est_o.data.variance <= variance;
    est_o.data.power    <= power_out;
    est_o.data.velocity <= r0_zero_out || r1_zero_out ? '0 : velocity_out;
    est_o.slot          <= side_out.slot;
    est_o.slot_first    <= side_out.slot_first;
    est_o.slot_last     <= side_out.slot_last;
    est_o.ens_first     <= side_out.ens_first;
    est_o.ens_last      <= side_out.ens_last;
  end

  assign est_o.valid = valid[LATENCY];

`ifndef SYNTHESIS
  localparam logic [R_W-1:0] SUM_LIMIT = R_W'(1) << 61;

  // Gates carry a legal M, c_g and sums
  a_rows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      corr_i.valid |-> corr_i.tag.rows >= N_W'(ROUNDS_MIN) && corr_i.tag.rows <= N_W'(ROUNDS_MAX)
                       && corr_i.tag.rows <= N_W'(CFG.lanes))
  else $error("estimator gate with M out of range");

  a_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      corr_i.valid |-> corr_i.count >= COUNT_W'(1) && corr_i.count <= COUNT_W'(WINDOW_MAX))
  else $error("estimator gate with c_g out of range");

  a_sums :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      corr_i.valid |-> corr_i.r0 < SUM_LIMIT && magnitude(
      corr_i.r1_re
  ) < SUM_LIMIT && magnitude(
      corr_i.r1_im
  ) < SUM_LIMIT)
  else $error("estimator gate with sums out of range");

  // Valid is known, and the output word keeps its reserved bits clear
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(est_o.valid))
  else $error("estimator valid unknown");

  a_reserved :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) est_o.valid |-> est_o.data.reserved == '0)
  else $error("estimator reserved bits set");

  // A normalized nonzero R1 has its leading one at bit 29 or 30 of x or y
  a_normalized :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid[NORM_STAGE] && !$past(
      r1_zero_3
  ) |-> (x0_4[NORM_W-1] != x0_4[NORM_W-2]) || (y0_4[NORM_W-1] != y0_4[NORM_W-2]) || x0_4[
      NORM_W-2:NORM_W-3] != {2{x0_4[NORM_W-1]}} || y0_4[NORM_W-2:NORM_W-3] != {2{y0_4[NORM_W-1]}})
  else $error("estimator normalization lost the leading one");
`endif

endmodule
