// Gain, NCO and mixer

module kdb_nco_mixer
  import kdb_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     valid_i,
    input  logic                     first_i,
    input  logic                     active_i,
    input  logic        [BEAM_W-1:0] beam_i,
    input  logic        [ SUM_W-1:0] sum_i,
    input  logic        [       3:0] gain_shift_i,
    input  logic        [ NCO_W-1:0] nco_inc_i,
    input  logic        [ NCO_W-1:0] nco_phase_i,
    input  side_t                    side_i,
    output logic                     valid_o,
    output logic signed [ MIX_W-1:0] i_o,
    output logic signed [ MIX_W-1:0] q_o,
    output side_t                    side_o,
    output logic                     sat_o
);

  localparam int STAGES = 6;
  localparam int X_LOW_W = MIX_W / 2;
  localparam int X_HIGH_W = MIX_W - X_LOW_W;
  localparam int PART_W = X_HIGH_W + SINE_W + 1;
  localparam int ROUND_W = SUM_W + 1;
  localparam int QUARTER_W = NCO_IDX_W - 2;
  localparam int PROD_W = MIX_W + SINE_W;
  localparam int MIX_SHIFT = 15;
  localparam logic signed [MIX_W-1:0] MIX_MAX = {1'b0, {(MIX_W - 1) {1'b1}}};
  localparam logic signed [MIX_W-1:0] MIX_MIN = {1'b1, {(MIX_W - 1) {1'b0}}};

  // Control pipeline
  logic  [STAGES:1] valid_q;
  side_t [STAGES:1] side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      side_q  <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], valid_i};
      side_q  <= {side_q[STAGES-1:1], side_i};
    end
  end

  // Phase per beam
  // The phase is an angle modulo 2^32, so the add wraps by design.
  logic [MAX_BEAMS-1:0][NCO_W-1:0] phase_q;
  logic [NCO_W-1:0] theta;

  assign theta = first_i ? nco_phase_i : phase_q[beam_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (valid_i) begin
      phase_q[beam_i] <= theta + nco_inc_i;
    end
  end

  // Stage 1: gain rounding and table index
  logic signed [  ROUND_W-1:0] gain_half;
  logic signed [  ROUND_W-1:0] rounded_q;
  logic        [          3:0] shift_q;
  logic        [NCO_IDX_W-1:0] index_q;

  assign gain_half = (gain_shift_i == 0) ? '0 : ROUND_W'(1) <<< (gain_shift_i - 1);

  // Round the phase to the table index, whose low bits only carry into the rounding
  // verilator lint_off UNUSEDSIGNAL
  logic [NCO_W-1:0] theta_rounded;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCO_IDX_W-1:0] index_next;

  assign theta_rounded = theta + NCO_W'(1 << (NCO_W - NCO_IDX_W - 1));
  assign index_next    = theta_rounded[NCO_W-1-:NCO_IDX_W];

  always_ff @(posedge clk) begin
    rounded_q <= active_i ? ROUND_W'($signed(sum_i)) + gain_half : '0;
    shift_q   <= gain_shift_i;
    index_q   <= index_next;
  end

  // Stage 2: gain shift with saturation, table lookup
  logic signed [ROUND_W-1:0] shifted;
  logic signed [MIX_W-1:0] x_q;
  logic gain_sat_q;
  logic [1:0] quadrant;
  logic [QUARTER_W-1:0] entry;
  logic [QUARTER_W:0] entry_up;
  logic [QUARTER_W:0] entry_down;
  logic [SINE_W-1:0] sin_entry;
  logic [SINE_W-1:0] cos_entry;
  logic [SINE_W-1:0] sin_entry_q;
  logic [SINE_W-1:0] cos_entry_q;
  logic sin_neg_q;
  logic cos_neg_q;

  assign shifted  = rounded_q >>> shift_q;
  assign quadrant = index_q[NCO_IDX_W-1-:2];
  assign entry    = index_q[QUARTER_W-1:0];

  // Mirror the odd quadrants about the table's last entry
  assign entry_up   = {1'b0, entry};
  assign entry_down = (QUARTER_W + 1)'(1 << QUARTER_W) - entry_up;

  kdb_sine_rom u_sin_rom (
      .addr_i (quadrant[0] ? entry_down : entry_up),
      .value_o(sin_entry)
  );

  kdb_sine_rom u_cos_rom (
      .addr_i (quadrant[0] ? entry_up : entry_down),
      .value_o(cos_entry)
  );

  always_ff @(posedge clk) begin
    if (shifted > ROUND_W'(MIX_MAX)) begin
      x_q <= MIX_MAX;
    end else if (shifted < ROUND_W'(MIX_MIN)) begin
      x_q <= MIX_MIN;
    end else begin
      x_q <= shifted[MIX_W-1:0];
    end
    gain_sat_q  <= (shifted > ROUND_W'(MIX_MAX)) || (shifted < ROUND_W'(MIX_MIN));
    sin_entry_q <= sin_entry;
    cos_entry_q <= cos_entry;
    sin_neg_q   <= quadrant[1];
    cos_neg_q   <= quadrant[1] ^ quadrant[0];
  end

  // Stage 3: signed sine and cosine
  logic signed [SINE_W-1:0] sin_q;
  logic signed [SINE_W-1:0] cos_q;
  logic signed [MIX_W-1:0] x_d_q;
  logic gain_sat_d_q;

  always_ff @(posedge clk) begin
    sin_q        <= sin_neg_q ? -$signed(sin_entry_q) : $signed(sin_entry_q);
    cos_q        <= cos_neg_q ? -$signed(cos_entry_q) : $signed(cos_entry_q);
    x_d_q        <= x_q;
    gain_sat_d_q <= gain_sat_q;
  end

  // Stage 4: partial products of the sample halves
  // Split the 18-bit sample so that each product fits one stage at the clock
  logic signed [X_HIGH_W-1:0] x_high;
  logic signed [X_LOW_W:0] x_low;
  logic signed [PART_W-1:0] part_i_high_q;
  logic signed [PART_W-1:0] part_i_low_q;
  logic signed [PART_W-1:0] part_q_high_q;
  logic signed [PART_W-1:0] part_q_low_q;
  logic gain_sat_m_q;

  assign x_high = x_d_q[MIX_W-1-:X_HIGH_W];
  assign x_low  = {1'b0, x_d_q[X_LOW_W-1:0]};

  always_ff @(posedge clk) begin
    part_i_high_q <= PART_W'(x_high * cos_q);
    part_i_low_q  <= PART_W'(x_low * cos_q);
    part_q_high_q <= PART_W'(x_high * sin_q);
    part_q_low_q  <= PART_W'(x_low * sin_q);
    gain_sat_m_q  <= gain_sat_d_q;
  end

  // Stage 5: products
  logic signed [PROD_W-1:0] prod_i_q;
  logic signed [PROD_W-1:0] prod_q_q;
  logic gain_sat_p_q;

  always_ff @(posedge clk) begin
    prod_i_q     <= (PROD_W'(part_i_high_q) <<< X_LOW_W) + PROD_W'(part_i_low_q);
    prod_q_q     <= (PROD_W'(part_q_high_q) <<< X_LOW_W) + PROD_W'(part_q_low_q);
    gain_sat_p_q <= gain_sat_m_q;
  end

  // Stage 6: round half up and narrow, Q takes the negated product
  // An 18-bit sample times a table value of at most 32,767 in magnitude,
  // shifted by 15, always fits 18 bits, so the saturation is an identity.
  localparam logic signed [PROD_W:0] MIX_HALF = (PROD_W + 1)'(1) <<< (MIX_SHIFT - 1);
  // The low bits only carry into the rounding, the top bits feed an assertion
  // verilator lint_off UNUSEDSIGNAL
  logic signed [PROD_W:0] round_i;
  logic signed [PROD_W:0] round_q;
  // verilator lint_on UNUSEDSIGNAL

  assign round_i = (PROD_W + 1)'(prod_i_q) + MIX_HALF;
  assign round_q = MIX_HALF - (PROD_W + 1)'(prod_q_q);

  always_ff @(posedge clk) begin
    i_o <= round_i[MIX_SHIFT+:MIX_W];
    q_o <= round_q[MIX_SHIFT+:MIX_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_o <= 1'b0;
    end else begin
      sat_o <= valid_q[STAGES-1] && gain_sat_p_q;
    end
  end

  assign valid_o = valid_q[STAGES];
  assign side_o  = side_q[STAGES];

`ifndef SYNTHESIS
  a_mix_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[STAGES-1] |->
      round_i[PROD_W:MIX_SHIFT+MIX_W-1] == {(PROD_W - MIX_SHIFT - MIX_W + 2) {round_i[PROD_W]}}
      && round_q[PROD_W:MIX_SHIFT+MIX_W-1] == {(PROD_W - MIX_SHIFT - MIX_W + 2) {round_q[PROD_W]}})
  else $error("mixer output exceeds its width");

  a_quiet_out :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_o |-> !sat_o)
  else $error("saturation reported without a sample");
`endif

endmodule
