// Pipelined adder tree

module kdb_adder_tree #(
    parameter  int INPUTS = 32,
    parameter  int IN_W   = 24,
    localparam int LEVELS = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int OUT_W  = IN_W + LEVELS
) (
    input  logic                    clk,
    input  logic signed [ IN_W-1:0] in_i [INPUTS],
    output logic signed [OUT_W-1:0] sum_o
);

  localparam int LEAVES = 1 << LEVELS;

  // Grow one bit per level and register every level
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;
    localparam int WIDTH = IN_W + level;

    logic signed [WIDTH-1:0] node[NODES];

    if (level == 0) begin : g_leaf
      for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_node
        if (leaf < INPUTS) begin : g_input
          assign node[leaf] = in_i[leaf];
        end else begin : g_pad
          assign node[leaf] = '0;
        end
      end
    end else begin : g_add
      for (genvar index = 0; index < NODES; index++) begin : g_node
        always_ff @(posedge clk) begin
          node[index] <= WIDTH'(g_level[level-1].node[2*index])
                       + WIDTH'(g_level[level-1].node[2*index+1]);
        end
      end
    end
  end

  assign sum_o = g_level[LEVELS].node[0];

endmodule
