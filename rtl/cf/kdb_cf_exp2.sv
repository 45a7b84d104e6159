// Pipelined exp2 of a negative value

module kdb_cf_exp2
  import kdb_cf_pkg::*;
#(
    localparam int SHIFT_W = $clog2(EXP_SHIFT_MAX + 1),
    localparam int RATIO_W = LOG_FRAC + 1,
    localparam int LATENCY = 4
) (
    input  logic                clk,
    input  logic [   LATENCY:1] stage_valid_i,
    input  logic [LOG_FRAC-1:0] fraction_i,
    input  logic [ SHIFT_W-1:0] shift_i,
    output logic [ RATIO_W-1:0] ratio_o
);

  localparam int BASE_W = LOG_FRAC + 1;
  localparam int STEP_W = 11;
  localparam int PRODUCT_W = STEP_W + TABLE_STEP_W;
  localparam int SUM_W = LOG_FRAC + 2;
  localparam int ROUND_HALF = 1 << (TABLE_STEP_W - 1);

  // Read the table at the top six fraction bits
  logic [      BASE_W-1:0] table_base;
  logic [      STEP_W-1:0] table_step;
  logic [      BASE_W-1:0] base_1;
  logic [      STEP_W-1:0] step_1;
  logic [TABLE_STEP_W-1:0] remainder_1;
  logic [     SHIFT_W-1:0] shift_1;

  kdb_cf_exp2_rom u_table (
      .index_i(fraction_i[LOG_FRAC-1-:TABLE_INDEX_W]),
      .base_o (table_base),
      .step_o (table_step)
  );

  always_ff @(posedge clk) begin
    base_1      <= table_base;
    step_1      <= table_step;
    remainder_1 <= fraction_i[TABLE_STEP_W-1:0];
    shift_1     <= shift_i;
  end

  // Multiply the step by the remainder
  logic [   BASE_W-1:0] base_2;
  logic [   STEP_W-1:0] step_2;
  logic [PRODUCT_W-1:0] product_2;
  logic [  SHIFT_W-1:0] shift_2;

  always_ff @(posedge clk) begin
    base_2    <= base_1;
    step_2    <= step_1;
    product_2 <= PRODUCT_W'(step_1) * PRODUCT_W'(remainder_1);
    shift_2   <= shift_1;
  end

  // Round the interpolation and add the entry
  logic [ STEP_W-1:0] interpolation;
  logic [  SUM_W-1:0] power_3;
  logic [SHIFT_W-1:0] shift_3;

  assign interpolation = STEP_W'((product_2 + PRODUCT_W'(ROUND_HALF)) >> TABLE_STEP_W);

  always_ff @(posedge clk) begin
    power_3 <= SUM_W'(base_2) + SUM_W'(interpolation);
    shift_3 <= shift_2;
  end

  // Scale by the octave, rounding half up
  logic [SUM_W-1:0] half;
  logic [SUM_W-1:0] scaled;

  assign half   = (SUM_W'(1) << shift_3) >> 1;
  assign scaled = (power_3 + half) >> shift_3;

  always_ff @(posedge clk) begin
    ratio_o <= RATIO_W'(scaled);
  end

`ifndef SYNTHESIS
  // Check only the stages that hold a value, because the datapath has no reset
  logic unused_stage_valid;
  assign unused_stage_valid = ^{stage_valid_i[LATENCY], stage_valid_i[1]};

  // The interpolation stays below the next table entry
  a_interpolation_bound :
  assert property (@(posedge clk) stage_valid_i[2] |-> interpolation <= step_2)
  else $error("exp2 interpolation passed the next table entry");

  // A shift of at least one keeps the ratio within 2^16
  a_ratio_bound :
  assert property (@(posedge clk) stage_valid_i[3] && shift_3 != '0 |-> scaled <= SUM_W'(1 << LOG_FRAC))
  else $error("exp2 ratio above one");
`endif

endmodule
