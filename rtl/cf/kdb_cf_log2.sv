// Pipelined log2

module kdb_cf_log2
  import kdb_cf_pkg::*;
#(
    parameter  int VALUE_W = R_W,
    localparam int LATENCY = 5
) (
    input  logic               clk,
    input  logic [  LATENCY:1] stage_valid_i,
    input  logic [VALUE_W-1:0] value_i,
    output logic [  LOG_W-1:0] log_o
);

  localparam int WIDE_W = 64;
  localparam int GROUP_W = 16;
  localparam int GROUPS = WIDE_W / GROUP_W;
  localparam int GROUP_INDEX_W = $clog2(GROUPS);
  localparam int LEAD_W = $clog2(GROUP_W);
  localparam int POSITION_W = $clog2(WIDE_W);
  localparam int BASE_W = LOG_FRAC;
  localparam int STEP_W = 11;
  localparam int PRODUCT_W = STEP_W + TABLE_STEP_W;
  localparam int FRACTION_W = LOG_FRAC;
  localparam int ROUND_HALF = 1 << (TABLE_STEP_W - 1);

  if (VALUE_W > WIDE_W) begin : g_width_check
    $error("kdb_cf_log2 takes at most 64 bits");
  end

  // Highest set bit of a group
  function automatic logic [LEAD_W-1:0] leading_one(logic [GROUP_W-1:0] bits);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
      if (bits[bit_index]) position = LEAD_W'(bit_index);
    end
    return position;
  endfunction

  logic [WIDE_W-1:0] wide;
  assign wide = WIDE_W'(value_i);

  // Find the leading one of every group
  logic [WIDE_W-1:0]             value_1;
  logic [GROUPS-1:0]             nonzero_1;
  logic [GROUPS-1:0][LEAD_W-1:0] lead_1;

  always_ff @(posedge clk) begin
    value_1 <= wide;
    for (int group = 0; group < GROUPS; group++) begin
      nonzero_1[group] <= |wide[group*GROUP_W+:GROUP_W];
      lead_1[group]    <= leading_one(wide[group*GROUP_W+:GROUP_W]);
    end
  end

  // Pick the top group and shift it to the top
  logic [GROUP_INDEX_W-1:0] top_group;
  logic [   POSITION_W-1:0] position_2;
  logic [       LEAD_W-1:0] fine_2;
  logic [       WIDE_W-1:0] coarse_2;

  always_comb begin
    top_group = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (nonzero_1[group]) top_group = GROUP_INDEX_W'(group);
    end
  end

  always_ff @(posedge clk) begin
    position_2 <= {top_group, lead_1[top_group]};
    fine_2     <= ~lead_1[top_group];
    coarse_2   <= value_1 << (GROUP_W * (GROUPS - 1 - int'(top_group)));
  end

  // Read the table at the top six bits below the leading one
  logic [  FRACTION_W-1:0] fraction;
  logic [      BASE_W-1:0] table_base;
  logic [      STEP_W-1:0] table_step;
  logic [  POSITION_W-1:0] position_3;
  logic [      BASE_W-1:0] base_3;
  logic [      STEP_W-1:0] step_3;
  logic [TABLE_STEP_W-1:0] remainder_3;

  assign fraction = FRACTION_W'((coarse_2 << fine_2) >> (WIDE_W - 1 - FRACTION_W));

  kdb_cf_log2_rom u_table (
      .index_i(fraction[FRACTION_W-1-:TABLE_INDEX_W]),
      .base_o (table_base),
      .step_o (table_step)
  );

  always_ff @(posedge clk) begin
    position_3  <= position_2;
    base_3      <= table_base;
    step_3      <= table_step;
    remainder_3 <= fraction[TABLE_STEP_W-1:0];
  end

  // Multiply the step by the remainder
  logic [POSITION_W-1:0] position_4;
  logic [    BASE_W-1:0] base_4;
  logic [ PRODUCT_W-1:0] product_4;
  logic [    STEP_W-1:0] step_4;

  always_ff @(posedge clk) begin
    position_4 <= position_3;
    base_4     <= base_3;
    step_4     <= step_3;
    product_4  <= PRODUCT_W'(step_3) * PRODUCT_W'(remainder_3);
  end

  // Round the interpolation and add the octave
  logic [STEP_W-1:0] interpolation;

  assign interpolation = STEP_W'((product_4 + PRODUCT_W'(ROUND_HALF)) >> TABLE_STEP_W);

  always_ff @(posedge clk) begin
    log_o <= {{(LOG_W - POSITION_W - LOG_FRAC) {1'b0}}, position_4, base_4} + LOG_W'(interpolation);
  end

`ifndef SYNTHESIS
  // Check only the stages that hold a value, because the datapath has no reset
  logic unused_stage_valid;
  assign unused_stage_valid = ^{stage_valid_i[LATENCY], stage_valid_i[3:1]};

  // The interpolation stays below the next table entry
  a_interpolation_bound :
  assert property (@(posedge clk) stage_valid_i[4] |-> interpolation <= step_4)
  else $error("log2 interpolation passed the next table entry");
`endif

endmodule
