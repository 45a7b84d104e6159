// Pipelined vectoring CORDIC

module kdb_cf_cordic
  import kdb_cf_pkg::*;
#(
    localparam int NORM_W  = NORM_MSB + 2,
    localparam int LATENCY = CORDIC_STAGES + 1
) (
    input  logic                       clk,
    input  logic        [   LATENCY:1] stage_valid_i,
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
  localparam int LOW_W = CORDIC_W / 2;
  localparam int HIGH_W = CORDIC_W - LOW_W;

  // Copies of the sign of y, one for each group of adder bits and one for z
  localparam int GROUP_W = 12;
  localparam int GROUPS = (CORDIC_W + GROUP_W - 1) / GROUP_W;
  localparam int Z_COPY = 2 * GROUPS;
  localparam int COPIES = Z_COPY + 1;

  logic signed [CORDIC_W-1:0] x         [CORDIC_STAGES+1];
  logic signed [CORDIC_W-1:0] y         [CORDIC_STAGES+1];
  logic        [ ANGLE_W-1:0] z         [CORDIC_STAGES+1];

  // The sign of y chooses add or subtract for every bit of three adders. A
  // single sign flop drove about 50 loads ahead of the ripple carry, so each
  // stage keeps its own copies, and synthesis must not join them again.
  // The copies load bit 32 of the sum rather than the sign bit 33, one carry
  // step earlier. The two bits are equal because the 31-bit inputs grow by
  // less than a factor of four, which the range check below asserts.
  (* keep *)
  logic        [  COPIES-1:0] negative_q[  CORDIC_STAGES];

  // Add with a carry-select high half
  // A 34-bit add built as one ripple chain missed the clock, so the high half
  // is formed for both carries alongside the low half and picked by its carry.
  function automatic logic [CORDIC_W-1:0] carry_select(logic [CORDIC_W-1:0] a,
                                                       logic [CORDIC_W-1:0] b, logic carry_in);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_no_carry;
    logic [HIGH_W-1:0] high_carry;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);
    high_no_carry = a[CORDIC_W-1:LOW_W] + b[CORDIC_W-1:LOW_W];
    high_carry = a[CORDIC_W-1:LOW_W] + b[CORDIC_W-1:LOW_W] + HIGH_W'(1);
    return {low[LOW_W] ? high_carry : high_no_carry, low[LOW_W-1:0]};
  endfunction

  // Rotate the left half plane by pi
  logic signed [CORDIC_W-1:0] x_start;
  logic signed [CORDIC_W-1:0] y_start;
  logic        [ ANGLE_W-1:0] z_start;

  always_comb begin
    if (x_i < 0) begin
      x_start = -CORDIC_W'(x_i);
      y_start = -CORDIC_W'(y_i);
      z_start = HALF_TURN;
    end else begin
      x_start = CORDIC_W'(x_i);
      y_start = CORDIC_W'(y_i);
      z_start = '0;
    end
  end

  always_ff @(posedge clk) begin
    x[0]          <= x_start;
    y[0]          <= y_start;
    z[0]          <= z_start;
    negative_q[0] <= {COPIES{y_start[CORDIC_W-2]}};
  end

  // Turn toward the x axis, one iteration a stage
  // Each subtraction is an add of the inverted operand with a carry in, so
  // the sign copies only steer inverters and carries.
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_iteration
    logic        [CORDIC_W-1:0] x_invert;
    logic        [CORDIC_W-1:0] y_invert;
    logic signed [CORDIC_W-1:0] x_shifted;
    logic signed [CORDIC_W-1:0] y_shifted;
    logic signed [CORDIC_W-1:0] x_next;
    logic signed [CORDIC_W-1:0] y_next;

    // Spread the sign copies over the bit groups
    always_comb begin
      for (int bit_index = 0; bit_index < CORDIC_W; bit_index++) begin
        x_invert[bit_index] = negative_q[i][bit_index/GROUP_W];
        y_invert[bit_index] = !negative_q[i][GROUPS+bit_index/GROUP_W];
      end
    end

    // Shift with the sign on its own, since the unsigned masks below would make it a logical shift
    assign x_shifted = x[i] >>> i;
    assign y_shifted = y[i] >>> i;

    // Add y to x when y is not negative, subtract it otherwise, and x from y the other way
    assign x_next = carry_select(x[i], y_shifted ^ x_invert, x_invert[0]);
    assign y_next = carry_select(y[i], x_shifted ^ y_invert, y_invert[0]);

    always_ff @(posedge clk) begin
      x[i+1] <= x_next;
      y[i+1] <= y_next;
      if (negative_q[i][Z_COPY]) begin
        z[i+1] <= z[i] - ANGLE_W'(ATAN[i]);
      end else begin
        z[i+1] <= z[i] + ANGLE_W'(ATAN[i]);
      end
    end

    if (i + 1 < CORDIC_STAGES) begin : g_sign
      always_ff @(posedge clk) begin
        negative_q[i+1] <= {COPIES{y_next[CORDIC_W-2]}};
      end
    end
  end

  assign x_o = x[CORDIC_STAGES];
  assign z_o = z[CORDIC_STAGES];

`ifndef SYNTHESIS
  localparam logic signed [CORDIC_W-1:0] LIMIT = CORDIC_W'(1) <<< (CORDIC_W - 2);

  // Check only the stages that hold a gate
  // The datapath has no reset, so the other stages can hold anything. The
  // registers of iteration i are i + 1 cycles behind x_i and y_i.

  // x stays positive and both parts keep a guard bit of headroom
  for (genvar i = 0; i <= CORDIC_STAGES; i++) begin : g_range_check
    a_range :
    assert property (@(posedge clk) stage_valid_i[i+1]
        |-> x[i] >= 0 && x[i] < LIMIT && y[i] < LIMIT && y[i] > -LIMIT)
    else $error("CORDIC stage %0d left its range", i);
  end

  // Every copy equals the sign of the y it stands for
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_sign_check
    a_sign_copies :
    assert property (@(posedge clk) stage_valid_i[i+1]
        |-> negative_q[i] == {COPIES{y[i][CORDIC_W-1]}})
    else $error("CORDIC stage %0d sign copies disagree with y", i);
  end
`endif

endmodule
