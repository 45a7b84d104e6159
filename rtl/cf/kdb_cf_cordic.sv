// Pipelined vectoring CORDIC

module kdb_cf_cordic
  import kdb_cf_pkg::*;
#(
    localparam int NORM_W = NORM_MSB + 2
) (
    input  logic                       clk,
    input  logic signed [  NORM_W-1:0] x_i,
    input  logic signed [  NORM_W-1:0] y_i,
    output logic signed [CORDIC_W-1:0] x_o,
    output logic        [ ANGLE_W-1:0] z_o
);

  // Rounded atan(2^-i) in units of pi/2^19
  localparam int ATAN[CORDIC_STAGES] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  logic signed [CORDIC_W-1:0] x[CORDIC_STAGES+1];
  logic signed [CORDIC_W-1:0] y[CORDIC_STAGES+1];
  logic        [ ANGLE_W-1:0] z[CORDIC_STAGES+1];

  // Rotate the left half plane by pi
  always_ff @(posedge clk) begin
    if (x_i < 0) begin
      x[0] <= -CORDIC_W'(x_i);
      y[0] <= -CORDIC_W'(y_i);
      z[0] <= HALF_TURN;
    end else begin
      x[0] <= CORDIC_W'(x_i);
      y[0] <= CORDIC_W'(y_i);
      z[0] <= '0;
    end
  end

  // Turn toward the x axis, one iteration a stage
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (y[i] >= 0) begin
        x[i+1] <= x[i] + (y[i] >>> i);
        y[i+1] <= y[i] - (x[i] >>> i);
        z[i+1] <= z[i] + ANGLE_W'(ATAN[i]);
      end else begin
        x[i+1] <= x[i] - (y[i] >>> i);
        y[i+1] <= y[i] + (x[i] >>> i);
        z[i+1] <= z[i] - ANGLE_W'(ATAN[i]);
      end
    end
  end

  assign x_o = x[CORDIC_STAGES];
  assign z_o = z[CORDIC_STAGES];

`ifndef SYNTHESIS
  localparam logic signed [CORDIC_W-1:0] LIMIT = CORDIC_W'(1) <<< (CORDIC_W - 2);

  // x stays positive and both parts keep a guard bit of headroom
  for (genvar i = 0; i <= CORDIC_STAGES; i++) begin : g_range_check
    a_range :
    assert property (@(posedge clk) !$isunknown(
        x[i]
    ) |-> x[i] >= 0 && x[i] < LIMIT && y[i] < LIMIT && y[i] > -LIMIT)
    else $error("CORDIC stage %0d left its range", i);
  end
`endif

endmodule
