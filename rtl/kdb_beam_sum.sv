// Beam summation

module kdb_beam_sum
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter type req_t = kdb_term_t,
    parameter type rsp_t = kdb_sum_t,
    localparam int LANES = CFG.channels * CFG.beams / SLOTS
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic         [1:0] position,
    input  kdb_slot_t          slot_i,
    input  req_t               req_i    [LANES],
    input  kdb_cascade_t       cascade_i,
    output kdb_cascade_t       cascade_o,
    output rsp_t               sum_o,
    output kdb_evt_t           evt_o
);

  localparam int BEAMS = CFG.beams;
  localparam int GROUPS = SLOTS / BEAMS;
  localparam int TREE_LEVELS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int TREE_LATENCY = TREE_LEVELS;
  localparam int MAIN_TREE_W = TERM_W + TREE_LEVELS;
  localparam int DAX_TREE_W = DAX_W + TREE_LEVELS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 0;
  localparam int MAIN_ACC_W = MAIN_TREE_W + GROUP_W;
  localparam int DAX_ACC_W = DAX_TREE_W + GROUP_W;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [BEAMS-1:0]  select;
    logic              load;
    kdb_out_tag_t      tag;
  } sideband_t;

  // The ring fields of the slot sideband serve the sample buffer only
  logic unused_slot_fields;

  assign unused_slot_fields = ^{slot_i.line_base, slot_i.own_end, slot_i.own_open};

  // Mask the terms of idle lanes
  logic signed [TERM_W-1:0] main_term [LANES];
  logic signed [ DAX_W-1:0] dax_a_term[LANES];
  logic signed [ DAX_W-1:0] dax_b_term[LANES];
  sideband_t                term_side;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      main_term[lane]  <= req_i[lane].valid ? req_i[lane].main : '0;
      dax_a_term[lane] <= req_i[lane].valid ? req_i[lane].dax_a : '0;
      dax_b_term[lane] <= req_i[lane].valid ? req_i[lane].dax_b : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_side <= '0;
    end else begin
      term_side.valid <= slot_i.valid;
      term_side.slot  <= slot_i.slot;
      term_side.load  <= slot_i.slot < SLOT_W'(BEAMS);
      term_side.tag   <= slot_i.tag;
      for (int beam = 0; beam < BEAMS; beam++) begin
        term_side.select[beam] <= slot_i.valid && 32'(slot_i.slot) % BEAMS == beam;
      end
    end
  end

  // Reduce the lanes of one slot
  logic signed [MAIN_TREE_W-1:0] main_tree;
  logic signed [ DAX_TREE_W-1:0] dax_a_tree;
  logic signed [ DAX_TREE_W-1:0] dax_b_tree;

  kdb_adder_tree #(
      .INPUTS(LANES),
      .IN_W  (TERM_W)
  ) u_main_tree (
      .clk  (clk),
      .in_i (main_term),
      .sum_o(main_tree)
  );

  kdb_adder_tree #(
      .INPUTS(LANES),
      .IN_W  (DAX_W)
  ) u_dax_a_tree (
      .clk  (clk),
      .in_i (dax_a_term),
      .sum_o(dax_a_tree)
  );

  kdb_adder_tree #(
      .INPUTS(LANES),
      .IN_W  (DAX_W)
  ) u_dax_b_tree (
      .clk  (clk),
      .in_i (dax_b_term),
      .sum_o(dax_b_tree)
  );

  // Align the sideband with the tree outputs
  sideband_t tree_side[TREE_LATENCY+1];

  assign tree_side[0] = term_side;

  for (genvar stage = 1; stage <= TREE_LATENCY; stage++) begin : g_side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_side[stage] <= '0;
      end else begin
        tree_side[stage] <= tree_side[stage-1];
      end
    end
  end

  // Decode the beam and the first group at the input, ahead of the wide
  // accumulator fan-out
  sideband_t              acc_side;
  logic                   tree_valid;
  logic      [SLOT_W-1:0] tree_slot;
  logic                   tree_load;

  assign acc_side   = tree_side[TREE_LATENCY];
  assign tree_valid = acc_side.valid;
  assign tree_slot  = acc_side.slot;
  assign tree_load  = acc_side.load;

  // Accumulate the slots of each beam. The accumulators hold only the bits
  // that the sum of one slice can reach, and the cascade sees them sign
  // extended to 32 bits.
  logic signed [MAIN_ACC_W-1:0] main_acc [BEAMS];
  logic signed [ DAX_ACC_W-1:0] dax_a_acc[BEAMS];
  logic signed [ DAX_ACC_W-1:0] dax_b_acc[BEAMS];

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_acc
    always_ff @(posedge clk) begin
      if (acc_side.select[beam]) begin
        if (tree_load) begin
          main_acc[beam]  <= MAIN_ACC_W'(main_tree);
          dax_a_acc[beam] <= DAX_ACC_W'(dax_a_tree);
          dax_b_acc[beam] <= DAX_ACC_W'(dax_b_tree);
        end else begin
          main_acc[beam]  <= main_acc[beam] + MAIN_ACC_W'(main_tree);
          dax_a_acc[beam] <= dax_a_acc[beam] + DAX_ACC_W'(dax_a_tree);
          dax_b_acc[beam] <= dax_b_acc[beam] + DAX_ACC_W'(dax_b_tree);
        end
      end
    end
  end

  // Hand the finished period to the cascade
  logic         own_valid;
  kdb_out_tag_t own_tag;
  kdb_sum_t     own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid <= 1'b0;
      own_tag   <= '0;
    end else begin
      own_valid <= tree_valid && tree_slot == SLOT_W'(SLOTS - 1);
      if (tree_valid && tree_slot == SLOT_W'(SLOTS - 1)) begin
        own_tag <= acc_side.tag;
      end
    end
  end

  always_comb begin
    own       = '0;
    own.valid = own_valid;
    own.tag   = own_tag;
    for (int beam = 0; beam < BEAMS; beam++) begin
      own.main[beam]  = SUM_W'(main_acc[beam]);
      own.dax_a[beam] = SUM_W'(dax_a_acc[beam]);
      own.dax_b[beam] = SUM_W'(dax_b_acc[beam]);
    end
  end

  kdb_cascade #(
      .CFG  (CFG),
      .req_t(kdb_sum_t),
      .rsp_t(rsp_t)
  ) u_cascade (
      .clk      (clk),
      .rst_n    (rst_n),
      .position (position),
      .own_i    (own),
      .cascade_i(cascade_i),
      .cascade_o(cascade_o),
      .sum_o    (sum_o),
      .evt_o    (evt_o)
  );

`ifndef SYNTHESIS
  // Slots arrive as a run of eight
  a_slot_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      slot_i.valid && slot_i.slot != SLOT_W'(SLOTS - 1)
      |=> slot_i.valid && slot_i.slot == $past(
      slot_i.slot
  ) + 1'b1)
  else $error("slot run broken");

  a_slot_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) slot_i.valid && !$past(
      slot_i.valid
  ) |-> slot_i.slot == '0)
  else $error("slot run does not start at slot 0");

  a_groups :
  assert property (@(posedge clk) GROUPS * BEAMS == SLOTS)
  else $error("beam count must divide the slot count");

  // Accumulators never wrap
  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_wrap
    logic signed [MAIN_ACC_W:0] main_wide;
    logic signed [ DAX_ACC_W:0] dax_a_wide;
    logic signed [ DAX_ACC_W:0] dax_b_wide;

    assign main_wide  = (MAIN_ACC_W + 1)'(main_acc[beam]) + (MAIN_ACC_W + 1)'(main_tree);
    assign dax_a_wide = (DAX_ACC_W + 1)'(dax_a_acc[beam]) + (DAX_ACC_W + 1)'(dax_a_tree);
    assign dax_b_wide = (DAX_ACC_W + 1)'(dax_b_acc[beam]) + (DAX_ACC_W + 1)'(dax_b_tree);

    a_no_wrap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        acc_side.select[beam] && !tree_load
        |-> main_wide[MAIN_ACC_W] == main_wide[MAIN_ACC_W-1]
         && dax_a_wide[DAX_ACC_W] == dax_a_wide[DAX_ACC_W-1]
         && dax_b_wide[DAX_ACC_W] == dax_b_wide[DAX_ACC_W-1])
    else $error("beam accumulator wrapped");
  end
`endif

endmodule
