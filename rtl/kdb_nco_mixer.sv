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

  localparam int STAGES = 8;
  localparam int RAILS = 2;
  localparam int X_LOW_W = MIX_W / 2;
  localparam int W_LOW_W = SINE_W / 2;
  localparam int LIMB_PROD_W = X_LOW_W + W_LOW_W;
  localparam int LIMB_PRODUCTS = 4;
  localparam int HH = 0;
  localparam int HL = 1;
  localparam int LH = 2;
  localparam int LL = 3;
  localparam int ROUND_W = SUM_W + 1;
  localparam int QUARTER_W = NCO_IDX_W - 2;
  localparam int PROD_W = MIX_W + SINE_W;
  localparam int MIX_SHIFT = 15;
  localparam int SUM_LOW_W = MIX_SHIFT + 2;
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

  // Stage 1: input registers, phase of this output
  logic [MAX_BEAMS-1:0][NCO_W-1:0] phase_q;
  logic [NCO_W-1:0] theta_q;
  logic [NCO_W-1:0] inc_q;
  logic [BEAM_W-1:0] beam_q;
  logic signed [SUM_W-1:0] sum_q;
  logic active_q;
  logic [3:0] gain_shift_q;

  always_ff @(posedge clk) begin
    theta_q      <= first_i ? nco_phase_i : phase_q[beam_i];
    inc_q        <= nco_inc_i;
    beam_q       <= beam_i;
    sum_q        <= $signed(sum_i);
    active_q     <= active_i;
    gain_shift_q <= gain_shift_i;
  end

  // Stage 2: next phase, gain rounding and table index
  // The phase is an angle modulo 2^32, so the add wraps by design. A beam's
  // phase is written a cycle after it is read, which is safe because the
  // same beam never comes in consecutive cycles (a_beam_spacing).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (valid_q[1]) begin
      phase_q[beam_q] <= theta_q + inc_q;
    end
  end

  logic signed [  ROUND_W-1:0] gain_half;
  logic signed [  ROUND_W-1:0] rounded_q;
  logic        [          3:0] shift_q;
  logic        [          1:0] quadrant_q;
  logic        [  QUARTER_W:0] sin_addr_q;
  logic        [  QUARTER_W:0] cos_addr_q;

  assign gain_half = (gain_shift_q == 0) ? '0 : ROUND_W'(1) <<< (gain_shift_q - 1);

  // Round the phase to the table index, whose low bits only carry into the rounding
  // verilator lint_off UNUSEDSIGNAL
  logic [NCO_W-1:0] theta_rounded;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCO_IDX_W-1:0] index_next;

  logic [QUARTER_W-1:0] entry;
  logic [QUARTER_W:0] entry_up;
  logic [QUARTER_W:0] entry_down;

  assign theta_rounded = theta_q + NCO_W'(1 << (NCO_W - NCO_IDX_W - 1));
  assign index_next    = theta_rounded[NCO_W-1-:NCO_IDX_W];

  // Mirror the odd quadrants about the table's last entry
  assign entry      = index_next[QUARTER_W-1:0];
  assign entry_up   = {1'b0, entry};
  assign entry_down = (QUARTER_W + 1)'(1 << QUARTER_W) - entry_up;

  // Register the table addresses, so the lookup has a stage of its own
  always_ff @(posedge clk) begin
    rounded_q  <= active_q ? ROUND_W'(sum_q) + gain_half : '0;
    shift_q    <= gain_shift_q;
    quadrant_q <= index_next[NCO_IDX_W-1-:2];
    sin_addr_q <= index_next[QUARTER_W] ? entry_down : entry_up;
    cos_addr_q <= index_next[QUARTER_W] ? entry_up : entry_down;
  end

  // Stage 3: gain shift with saturation, table lookup
  logic signed [ROUND_W-1:0] shifted;
  logic signed [MIX_W-1:0] x_q;
  logic gain_sat_q;
  logic [SINE_W-1:0] sin_entry;
  logic [SINE_W-1:0] cos_entry;
  logic [SINE_W-1:0] sin_entry_q;
  logic [SINE_W-1:0] cos_entry_q;
  logic sin_neg_q;
  logic cos_neg_q;

  assign shifted = rounded_q >>> shift_q;

  kdb_sine_rom u_sin_rom (
      .addr_i (sin_addr_q),
      .value_o(sin_entry)
  );

  kdb_sine_rom u_cos_rom (
      .addr_i (cos_addr_q),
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
    sin_neg_q   <= quadrant_q[1];
    cos_neg_q   <= quadrant_q[1] ^ quadrant_q[0];
  end

  // Stage 4: rail weights, the cosine for I and the negated sine for Q, and
  // one register pair for each limb product
  // Keep every copy, or synthesis joins the equal registers.
  logic signed [SINE_W-1:0] weight[RAILS];
  (* keep *) logic [X_LOW_W-1:0] x_limb_q[RAILS][LIMB_PRODUCTS];
  (* keep *) logic [W_LOW_W-1:0] weight_limb_q[RAILS][LIMB_PRODUCTS];
  logic [STAGES-1:4] gain_sat_d_q;

  assign weight[0] = cos_neg_q ? -$signed(cos_entry_q) : $signed(cos_entry_q);
  assign weight[1] = sin_neg_q ? $signed(sin_entry_q) : -$signed(sin_entry_q);

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int limb = 0; limb < LIMB_PRODUCTS; limb++) begin
        if (limb == HH || limb == HL) begin
          x_limb_q[rail][limb] <= x_q[MIX_W-1:X_LOW_W];
        end else begin
          x_limb_q[rail][limb] <= x_q[X_LOW_W-1:0];
        end
        if (limb == HH || limb == LH) begin
          weight_limb_q[rail][limb] <= weight[rail][SINE_W-1:W_LOW_W];
        end else begin
          weight_limb_q[rail][limb] <= weight[rail][W_LOW_W-1:0];
        end
      end
    end
    gain_sat_d_q <= {gain_sat_d_q[STAGES-2:4], gain_sat_q};
  end

  // Stage 5: limb products
  // The sample splits into a signed high and an unsigned low half of 9 bits,
  // the weight into halves of 8 bits, so each product is 9 by 8 bits.
  logic signed [LIMB_PROD_W-1:0] prod_hh_q[RAILS];
  logic signed [LIMB_PROD_W-1:0] prod_hl_q[RAILS];
  logic signed [LIMB_PROD_W-1:0] prod_lh_q[RAILS];
  logic [LIMB_PROD_W-1:0] prod_ll_q[RAILS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      prod_hh_q[rail] <= LIMB_PROD_W'($signed(x_limb_q[rail][HH]) * $signed(weight_limb_q[rail][HH]));
      prod_hl_q[rail] <= LIMB_PROD_W'($signed(x_limb_q[rail][HL]) * $signed({1'b0, weight_limb_q[rail][HL]}));
      prod_lh_q[rail] <= LIMB_PROD_W'($signed({1'b0, x_limb_q[rail][LH]}) * $signed(weight_limb_q[rail][LH]));
      prod_ll_q[rail] <= LIMB_PROD_W'(x_limb_q[rail][LL] * weight_limb_q[rail][LL]);
    end
  end

  // Stage 6: carry-save sum of the limb products and the rounding half
  // The high-high and low-low products do not overlap and are joined as
  // they are. The compression is written as gates so that the carry
  // propagates only in the two adder stages below.
  localparam logic [PROD_W:0] MIX_HALF = (PROD_W + 1)'(1) << (MIX_SHIFT - 1);

  function automatic logic [1:0][PROD_W:0] carry_save(input logic [PROD_W:0] a, input logic [PROD_W:0] b,
                                                      input logic [PROD_W:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  logic [1:0][PROD_W:0] csa_prod[RAILS];
  logic [PROD_W:0] csa_sum_q[RAILS];
  logic [PROD_W:0] csa_carry_q[RAILS];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      csa_prod[rail] = carry_save((PROD_W + 1)'($signed({prod_hh_q[rail], prod_ll_q[rail]})),
                                  (PROD_W + 1)'(prod_hl_q[rail]) <<< X_LOW_W,
                                  (PROD_W + 1)'(prod_lh_q[rail]) <<< W_LOW_W);
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      {csa_carry_q[rail], csa_sum_q[rail]} <= carry_save(csa_prod[rail][0], csa_prod[rail][1], MIX_HALF);
    end
  end

  // Stage 7: low bits of the rounded product and their carry
  logic [SUM_LOW_W-1:0] low_q[RAILS];
  logic [RAILS-1:0] low_carry_q;
  logic [PROD_W-SUM_LOW_W:0] high_sum_q[RAILS];
  logic [PROD_W-SUM_LOW_W:0] high_carry_q[RAILS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      {low_carry_q[rail], low_q[rail]} <= {1'b0, csa_sum_q[rail][SUM_LOW_W-1:0]}
          + {1'b0, csa_carry_q[rail][SUM_LOW_W-1:0]};
      high_sum_q[rail] <= csa_sum_q[rail][PROD_W:SUM_LOW_W];
      high_carry_q[rail] <= csa_carry_q[rail][PROD_W:SUM_LOW_W];
    end
  end

  // Stage 8: high bits, then narrow
  // An 18-bit sample times a table value of at most 32,767 in magnitude,
  // shifted by 15, always fits 18 bits, so the result needs no saturation.
  // The low bits only carry into the rounding, the top bits feed an assertion
  // verilator lint_off UNUSEDSIGNAL
  logic signed [PROD_W:0] rounded[RAILS];
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rounded[rail] = {high_sum_q[rail] + high_carry_q[rail] + (PROD_W - SUM_LOW_W + 1)'(low_carry_q[rail]),
                       low_q[rail]};
    end
  end

  always_ff @(posedge clk) begin
    i_o <= rounded[0][MIX_SHIFT+:MIX_W];
    q_o <= rounded[1][MIX_SHIFT+:MIX_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_o <= 1'b0;
    end else begin
      sat_o <= valid_q[STAGES-1] && gain_sat_d_q[STAGES-1];
    end
  end

  assign valid_o = valid_q[STAGES];
  assign side_o  = side_q[STAGES];

`ifndef SYNTHESIS
  a_mix_fits :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      valid_q[STAGES-1] |->
      rounded[0][PROD_W:MIX_SHIFT+MIX_W-1] == {(PROD_W - MIX_SHIFT - MIX_W + 2) {rounded[0][PROD_W]}}
      && rounded[1][PROD_W:MIX_SHIFT+MIX_W-1] == {(PROD_W - MIX_SHIFT - MIX_W + 2) {rounded[1][PROD_W]}})
  else $error("mixer output exceeds its width");

  a_beam_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_i && valid_q[1] |-> beam_i != beam_q)
  else $error("NCO phase of one beam updated in consecutive cycles");

  a_quiet_out :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !valid_o |-> !sat_o)
  else $error("saturation reported without a sample");
`endif

endmodule
