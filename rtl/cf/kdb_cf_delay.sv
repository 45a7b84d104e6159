// Datapath delay line

module kdb_cf_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [DEPTH-1:0][WIDTH-1:0] line;

  always_ff @(posedge clk) begin
    line[0] <= data_i;
    for (int stage = 1; stage < DEPTH; stage++) begin
      line[stage] <= line[stage-1];
    end
  end

  assign data_o = line[DEPTH-1];

`ifndef SYNTHESIS
  if (DEPTH < 1) begin : g_depth_check
    $error("kdb_cf_delay needs a depth of at least one");
  end
`endif

endmodule
