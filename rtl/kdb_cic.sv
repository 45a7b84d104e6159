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

  localparam int STAGES = 8;
  localparam int CHANNELS = 2;
  localparam int W1 = 32;
  localparam int W2 = 46;
  localparam int W3 = 58;
  localparam logic signed [FIR_IN_W-1:0] OUT_MAX = {1'b0, {(FIR_IN_W - 1) {1'b1}}};
  localparam logic signed [FIR_IN_W-1:0] OUT_MIN = {1'b1, {(FIR_IN_W - 1) {1'b0}}};
  localparam logic signed [W3:0] SCALED_MAX = (W3 + 1)'(OUT_MAX);
  localparam logic signed [W3:0] SCALED_MIN = (W3 + 1)'(OUT_MIN);

  // Control pipeline
  logic  [STAGES:1]             valid_q;
  logic  [     2:1]             first_q;
  logic  [STAGES:1]             instant_q;
  logic  [     5:1]             first_instant_q;
  logic  [     5:1][BEAM_W-1:0] beam_q;
  logic  [     7:1][       4:0] shift_q;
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
      first_q         <= {first_q[1], first_i};
      instant_q       <= {instant_q[STAGES-1:1], instant_i};
      first_instant_q <= {first_instant_q[4:1], first_instant_i};
      beam_q          <= {beam_q[4:1], beam_i};
      shift_q         <= {shift_q[6:1], shift_i};
      side_q          <= {side_q[STAGES-1:1], side_i};
    end
  end

  // Strobes for the stateful stages
  logic update_y1;
  logic update_y2;
  logic update_y3;
  logic update_c1;
  logic update_c2;
  logic update_c3;

  assign update_y1 = valid_i;
  assign update_y2 = valid_q[1];
  assign update_y3 = valid_q[2];
  assign update_c1 = valid_q[3] && instant_q[3];
  assign update_c2 = valid_q[4] && instant_q[4];
  assign update_c3 = valid_q[5] && instant_q[5];

  logic [CHANNELS-1:0] sat_chan;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    // Integrators, restarted by the line's first sample
    logic signed [W1-1:0] y1_q[MAX_BEAMS];
    logic signed [W2-1:0] y2_q[MAX_BEAMS];
    logic signed [W3-1:0] y3_q[MAX_BEAMS];
    // The extra bit of each sum feeds only the no-wrap assertions
    // verilator lint_off UNUSEDSIGNAL
    logic signed [W1:0] y1_sum;
    logic signed [W2:0] y2_sum;
    logic signed [W3:0] y3_sum;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [W1-1:0] y1_p;
    logic signed [W2-1:0] y2_p;
    logic signed [W3-1:0] y3_p;

    assign y1_sum = (first_i ? '0 : (W1 + 1)'(y1_q[beam_i])) + (W1 + 1)'($signed(data_i[ch]));
    assign y2_sum = (first_q[1] ? '0 : (W2 + 1)'(y2_q[beam_q[1]])) + (W2 + 1)'(y1_p);
    assign y3_sum = (first_q[2] ? '0 : (W3 + 1)'(y3_q[beam_q[2]])) + (W3 + 1)'(y2_p);

    always_ff @(posedge clk) begin
      y1_p <= y1_sum[W1-1:0];
      y2_p <= y2_sum[W2-1:0];
      y3_p <= y3_sum[W3-1:0];
      if (update_y1) begin
        y1_q[beam_i] <= y1_sum[W1-1:0];
      end
      if (update_y2) begin
        y2_q[beam_q[1]] <= y2_sum[W2-1:0];
      end
      if (update_y3) begin
        y3_q[beam_q[2]] <= y3_sum[W3-1:0];
      end
    end

    // Combs, whose history starts from zero at the first instant
    logic signed [W3-1:0] v_q  [MAX_BEAMS];
    logic signed [W3-1:0] c1_q [MAX_BEAMS];
    logic signed [W3-1:0] c2_q [MAX_BEAMS];
    logic signed [W3-1:0] c1_p;
    logic signed [W3-1:0] c2_p;
    logic signed [W3-1:0] c3_p;
    logic signed [W3-1:0] c1;
    logic signed [W3-1:0] c2;
    logic signed [W3-1:0] c3;

    assign c1 = y3_p - (first_instant_q[3] ? '0 : v_q[beam_q[3]]);
    assign c2 = c1_p - (first_instant_q[4] ? '0 : c1_q[beam_q[4]]);
    assign c3 = c2_p - (first_instant_q[5] ? '0 : c2_q[beam_q[5]]);

    always_ff @(posedge clk) begin
      c1_p <= c1;
      c2_p <= c2;
      c3_p <= c3;
      if (update_c1) begin
        v_q[beam_q[3]] <= y3_p;
      end
      if (update_c2) begin
        c1_q[beam_q[4]] <= c1_p;
      end
      if (update_c3) begin
        c2_q[beam_q[5]] <= c2_p;
      end
    end

    // Normalize with round half up and saturation
    logic signed [W3:0] round_p;
    logic signed [W3:0] half;
    logic signed [W3:0] scaled;
    logic signed [FIR_IN_W-1:0] z_q;

    assign half   = (shift_q[6] == 0) ? '0 : (W3 + 1)'(1) <<< (shift_q[6] - 1);
    assign scaled = round_p >>> shift_q[7];

    always_ff @(posedge clk) begin
      round_p <= (W3 + 1)'(c3_p) + half;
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
    assert property (@(posedge clk) disable iff (!rst_n) update_y1 |-> y1_sum[W1] == y1_sum[W1-1])
    else $error("CIC integrator 1 wrapped");

    a_y2_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) update_y2 |-> y2_sum[W2] == y2_sum[W2-1])
    else $error("CIC integrator 2 wrapped");

    a_y3_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) update_y3 |-> y3_sum[W3] == y3_sum[W3-1])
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
  a_first_instant :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && first_instant_i |-> instant_i)
  else $error("first instant flag outside an instant");

  a_first_sample :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i && first_i |-> first_instant_i || !instant_i)
  else $error("line restarted without restarting the combs");
`endif

endmodule
