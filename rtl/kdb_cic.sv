// Three-stage CIC decimator

module kdb_cic
  import kdb_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   valid_i,
    input  logic                                   first_i,
    input  logic                                   instant_i,
    input  logic                                   first_instant_i,
    input  logic        [BEAM_W-1:0]               beam_i,
    input  logic signed [       1:0][CIC_IN_W-1:0] data_i,
    input  logic        [       4:0]               shift_i,
    input  side_t                                  side_i,
    output logic                                   valid_o,
    output logic signed [       1:0][FIR_IN_W-1:0] data_o,
    output side_t                                  side_o,
    output logic                                   sat_o
);

  localparam int STAGES = 10;
  localparam int CHANNELS = 2;
  localparam int W1 = 32;
  localparam int W2 = 46;
  localparam int W3 = 58;
  localparam int LOW_W = 29;
  localparam int HI1_W = W1 - LOW_W;
  localparam int HI2_W = W2 - LOW_W;
  localparam int HI3_W = W3 - LOW_W;
  localparam logic signed [FIR_IN_W-1:0] OUT_MAX = {1'b0, {(FIR_IN_W - 1) {1'b1}}};
  localparam logic signed [FIR_IN_W-1:0] OUT_MIN = {1'b1, {(FIR_IN_W - 1) {1'b0}}};
  localparam logic signed [W3:0] SCALED_MAX = (W3 + 1)'(OUT_MAX);
  localparam logic signed [W3:0] SCALED_MIN = (W3 + 1)'(OUT_MIN);

  // Control pipeline
  logic  [STAGES:1]             valid_q;
  logic  [     3:1]             first_q;
  logic  [STAGES:1]             instant_q;
  logic  [     6:1]             first_instant_q;
  logic  [     7:1][BEAM_W-1:0] beam_q;
  logic  [     9:1][       4:0] shift_q;
  side_t [STAGES:1]             side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      first_q         <= '0;
      instant_q       <= '0;
      first_instant_q <= '0;
      beam_q          <= '0;
      shift_q         <= '0;
      side_q          <= '0;
    end else begin
      valid_q         <= {valid_q[STAGES-1:1], valid_i};
      first_q         <= {first_q[2:1], first_i};
      instant_q       <= {instant_q[STAGES-1:1], instant_i};
      first_instant_q <= {first_instant_q[5:1], first_instant_i};
      beam_q          <= {beam_q[6:1], beam_i};
      shift_q         <= {shift_q[8:1], shift_i};
      side_q          <= {side_q[STAGES-1:1], side_i};
    end
  end

  // Strobes for the stateful stages
  logic [4:1] update_int;
  logic [7:4] update_comb;

  assign update_int  = valid_q[4:1];
  assign update_comb = valid_q[7:4] & instant_q[7:4];

  // Rounding half, in a low part and a high part a stage later
  // Each part takes only its own bits.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [W3:0] half_early;
  logic signed [W3:0] half_late;
  // verilator lint_on UNUSEDSIGNAL

  assign half_early = (shift_q[6] == 0) ? '0 : (W3 + 1)'(1) <<< (shift_q[6] - 1);
  assign half_late  = (shift_q[7] == 0) ? '0 : (W3 + 1)'(1) <<< (shift_q[7] - 1);

  logic [CHANNELS-1:0] sat_chan;

  // Each stage reads its history one cycle ahead, into a register that holds
  // zero for a restart. Strobes of one beam are never in consecutive cycles
  // (a_beam_spacing), so the entry read was not written in between.
  // Every value is split into low bits and a high part that follows one
  // stage later with the carry or borrow.
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    logic signed [CIC_IN_W-1:0] x_q;

    always_ff @(posedge clk) begin
      x_q <= data_i[ch];
    end

    // Integrators, restarted by the line's first sample
    logic        [LOW_W-1:0] y1_lo_q      [MAX_BEAMS];
    logic signed [HI1_W-1:0] y1_hi_q      [MAX_BEAMS];
    logic        [LOW_W-1:0] y2_lo_q      [MAX_BEAMS];
    logic signed [HI2_W-1:0] y2_hi_q      [MAX_BEAMS];
    logic        [LOW_W-1:0] y3_lo_q      [MAX_BEAMS];
    logic signed [HI3_W-1:0] y3_hi_q      [MAX_BEAMS];
    logic        [LOW_W-1:0] y1_lo_hist_q;
    logic signed [HI1_W-1:0] y1_hi_hist_q;
    logic        [LOW_W-1:0] y2_lo_hist_q;
    logic signed [HI2_W-1:0] y2_hi_hist_q;
    logic        [LOW_W-1:0] y3_lo_hist_q;
    logic signed [HI3_W-1:0] y3_hi_hist_q;
    // The extra bit of each high sum feeds only the no-wrap assertions
    // verilator lint_off UNUSEDSIGNAL
    logic signed [  HI1_W:0] y1_hi_sum;
    logic signed [  HI2_W:0] y2_hi_sum;
    logic signed [  HI3_W:0] y3_hi_sum;
    // verilator lint_on UNUSEDSIGNAL
    logic        [  LOW_W:0] y1_lo_sum;
    logic        [  LOW_W:0] y2_lo_sum;
    logic        [  LOW_W:0] y3_lo_sum;
    logic        [LOW_W-1:0] y1_lo_p;
    logic                    y1_carry_p;
    logic                    x_neg_p;
    logic signed [HI1_W-1:0] y1_hi_p;
    logic        [LOW_W-1:0] y2_lo_p;
    logic                    y2_carry_p;
    logic signed [HI2_W-1:0] y2_hi_p;
    logic        [LOW_W-1:0] y3_lo_p;
    logic                    y3_carry_p;
    logic signed [HI3_W-1:0] y3_hi_p;

    assign y1_lo_sum = {1'b0, y1_lo_hist_q} + {1'b0, LOW_W'(x_q)};
    assign y1_hi_sum = (HI1_W + 1)'(y1_hi_hist_q) - (HI1_W + 1)'(x_neg_p)
        + (HI1_W + 1)'({1'b0, y1_carry_p});
    assign y2_lo_sum = {1'b0, y2_lo_hist_q} + {1'b0, y1_lo_p};
    assign y2_hi_sum = (HI2_W + 1)'(y2_hi_hist_q) + (HI2_W + 1)'(y1_hi_p)
        + (HI2_W + 1)'({1'b0, y2_carry_p});
    assign y3_lo_sum = {1'b0, y3_lo_hist_q} + {1'b0, y2_lo_p};
    assign y3_hi_sum = (HI3_W + 1)'(y3_hi_hist_q) + (HI3_W + 1)'(y2_hi_p)
        + (HI3_W + 1)'({1'b0, y3_carry_p});

    always_ff @(posedge clk) begin
      y1_lo_hist_q <= first_i ? '0 : y1_lo_q[beam_i];
      y1_hi_hist_q <= first_q[1] ? '0 : y1_hi_q[beam_q[1]];
      y2_lo_hist_q <= first_q[1] ? '0 : y2_lo_q[beam_q[1]];
      y2_hi_hist_q <= first_q[2] ? '0 : y2_hi_q[beam_q[2]];
      y3_lo_hist_q <= first_q[2] ? '0 : y3_lo_q[beam_q[2]];
      y3_hi_hist_q <= first_q[3] ? '0 : y3_hi_q[beam_q[3]];
      y1_lo_p      <= y1_lo_sum[LOW_W-1:0];
      y1_carry_p   <= y1_lo_sum[LOW_W];
      x_neg_p      <= x_q[CIC_IN_W-1];
      y1_hi_p      <= y1_hi_sum[HI1_W-1:0];
      y2_lo_p      <= y2_lo_sum[LOW_W-1:0];
      y2_carry_p   <= y2_lo_sum[LOW_W];
      y2_hi_p      <= y2_hi_sum[HI2_W-1:0];
      y3_lo_p      <= y3_lo_sum[LOW_W-1:0];
      y3_carry_p   <= y3_lo_sum[LOW_W];
      y3_hi_p      <= y3_hi_sum[HI3_W-1:0];
      if (update_int[1]) begin
        y1_lo_q[beam_q[1]] <= y1_lo_sum[LOW_W-1:0];
      end
      if (update_int[2]) begin
        y1_hi_q[beam_q[2]] <= y1_hi_sum[HI1_W-1:0];
        y2_lo_q[beam_q[2]] <= y2_lo_sum[LOW_W-1:0];
      end
      if (update_int[3]) begin
        y2_hi_q[beam_q[3]] <= y2_hi_sum[HI2_W-1:0];
        y3_lo_q[beam_q[3]] <= y3_lo_sum[LOW_W-1:0];
      end
      if (update_int[4]) begin
        y3_hi_q[beam_q[4]] <= y3_hi_sum[HI3_W-1:0];
      end
    end

    // Combs, whose history starts from zero at the first instant
    logic        [LOW_W-1:0] v_lo_q       [MAX_BEAMS];
    logic signed [HI3_W-1:0] v_hi_q       [MAX_BEAMS];
    logic        [LOW_W-1:0] c1_lo_q      [MAX_BEAMS];
    logic signed [HI3_W-1:0] c1_hi_q      [MAX_BEAMS];
    logic        [LOW_W-1:0] c2_lo_q      [MAX_BEAMS];
    logic signed [HI3_W-1:0] c2_hi_q      [MAX_BEAMS];
    logic        [LOW_W-1:0] v_lo_hist_q;
    logic signed [HI3_W-1:0] v_hi_hist_q;
    logic        [LOW_W-1:0] c1_lo_hist_q;
    logic signed [HI3_W-1:0] c1_hi_hist_q;
    logic        [LOW_W-1:0] c2_lo_hist_q;
    logic signed [HI3_W-1:0] c2_hi_hist_q;
    logic        [  LOW_W:0] c1_lo;
    logic        [  LOW_W:0] c2_lo;
    logic        [  LOW_W:0] c3_lo;
    logic        [LOW_W-1:0] c1_lo_p;
    logic                    c1_borrow_p;
    logic signed [HI3_W-1:0] c1_hi_p;
    logic        [LOW_W-1:0] c2_lo_p;
    logic                    c2_borrow_p;
    logic signed [HI3_W-1:0] c2_hi_p;
    logic        [LOW_W-1:0] c3_lo_p;
    logic                    c3_borrow_p;
    logic signed [HI3_W-1:0] c3_hi_p;

    assign c1_lo = {1'b0, y3_lo_p} - {1'b0, v_lo_hist_q};
    assign c2_lo = {1'b0, c1_lo_p} - {1'b0, c1_lo_hist_q};
    assign c3_lo = {1'b0, c2_lo_p} - {1'b0, c2_lo_hist_q};

    always_ff @(posedge clk) begin
      v_lo_hist_q  <= first_instant_q[3] ? '0 : v_lo_q[beam_q[3]];
      v_hi_hist_q  <= first_instant_q[4] ? '0 : v_hi_q[beam_q[4]];
      c1_lo_hist_q <= first_instant_q[4] ? '0 : c1_lo_q[beam_q[4]];
      c1_hi_hist_q <= first_instant_q[5] ? '0 : c1_hi_q[beam_q[5]];
      c2_lo_hist_q <= first_instant_q[5] ? '0 : c2_lo_q[beam_q[5]];
      c2_hi_hist_q <= first_instant_q[6] ? '0 : c2_hi_q[beam_q[6]];
      c1_lo_p      <= c1_lo[LOW_W-1:0];
      c1_borrow_p  <= c1_lo[LOW_W];
      c1_hi_p      <= y3_hi_p - v_hi_hist_q - HI3_W'(c1_borrow_p);
      c2_lo_p      <= c2_lo[LOW_W-1:0];
      c2_borrow_p  <= c2_lo[LOW_W];
      c2_hi_p      <= c1_hi_p - c1_hi_hist_q - HI3_W'(c2_borrow_p);
      c3_lo_p      <= c3_lo[LOW_W-1:0];
      c3_borrow_p  <= c3_lo[LOW_W];
      c3_hi_p      <= c2_hi_p - c2_hi_hist_q - HI3_W'(c3_borrow_p);
      if (update_comb[4]) begin
        v_lo_q[beam_q[4]] <= y3_lo_p;
      end
      if (update_comb[5]) begin
        v_hi_q[beam_q[5]]  <= y3_hi_p;
        c1_lo_q[beam_q[5]] <= c1_lo_p;
      end
      if (update_comb[6]) begin
        c1_hi_q[beam_q[6]] <= c1_hi_p;
        c2_lo_q[beam_q[6]] <= c2_lo_p;
      end
      if (update_comb[7]) begin
        c2_hi_q[beam_q[7]] <= c2_hi_p;
      end
    end

    // Normalize with round half up and saturation
    logic [LOW_W-1:0] half_lo_q;
    logic signed [W3-LOW_W:0] half_hi_q;
    logic [LOW_W:0] round_lo;
    logic [LOW_W-1:0] round_lo_p;
    logic [LOW_W-1:0] round_lo_d;
    logic round_carry_p;
    logic signed [W3-LOW_W:0] round_hi_p;
    logic signed [W3:0] round_p;
    logic signed [W3:0] scaled;
    logic signed [FIR_IN_W-1:0] z_q;

    assign round_lo = {1'b0, c3_lo_p} + {1'b0, half_lo_q};
    assign round_p  = {round_hi_p, round_lo_d};
    assign scaled   = round_p >>> shift_q[9];

    always_ff @(posedge clk) begin
      half_lo_q <= half_early[LOW_W-1:0];
      half_hi_q <= half_late[W3:LOW_W];
      round_lo_p <= round_lo[LOW_W-1:0];
      round_carry_p <= round_lo[LOW_W];
      round_lo_d <= round_lo_p;
      round_hi_p    <= (W3 - LOW_W + 1)'(c3_hi_p) + half_hi_q
          + (W3 - LOW_W + 1)'({1'b0, round_carry_p});
      if (scaled > SCALED_MAX) begin
        z_q <= OUT_MAX;
      end else if (scaled < SCALED_MIN) begin
        z_q <= OUT_MIN;
      end else begin
        z_q <= scaled[FIR_IN_W-1:0];
      end
    end

    assign data_o[ch]   = z_q;
    assign sat_chan[ch] = (scaled > SCALED_MAX) || (scaled < SCALED_MIN);

`ifndef SYNTHESIS
    // Integrators are sized for the longest line and must never wrap
    a_y1_no_wrap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) update_int[2] |-> y1_hi_sum[HI1_W] == y1_hi_sum[HI1_W-1])
    else $error("CIC integrator 1 wrapped");

    a_y2_no_wrap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        update_int[3] |-> y2_hi_sum[HI2_W] == y2_hi_sum[HI2_W-1])
    else $error("CIC integrator 2 wrapped");

    a_y3_no_wrap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        update_int[4] |-> y3_hi_sum[HI3_W] == y3_hi_sum[HI3_W-1])
    else $error("CIC integrator 3 wrapped");
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_o <= 1'b0;
    end else begin
      sat_o <= valid_q[STAGES-1] && instant_q[STAGES-1] && (|sat_chan);
    end
  end

  assign valid_o = valid_q[STAGES] && instant_q[STAGES];
  assign side_o  = side_q[STAGES];

`ifndef SYNTHESIS
  a_beam_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_i && valid_q[1] |-> beam_i != beam_q[1])
  else $error("CIC strobes of one beam in consecutive cycles");

  a_first_instant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_i && first_instant_i |-> instant_i)
  else $error("first instant flag outside an instant");

  a_first_sample :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_i && first_i |-> first_instant_i || !instant_i)
  else $error("line restarted without restarting the combs");
`endif

endmodule
