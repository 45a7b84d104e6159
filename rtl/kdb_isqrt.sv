// Pipelined integer square root

module kdb_isqrt #(
    parameter  int IN_W  = 42,
    localparam int OUT_W = (IN_W + 1) / 2
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] radicand_i,
    output logic [OUT_W-1:0] root_o
);

  // One root bit per stage, restoring
  localparam int PAD_W = 2 * OUT_W;
  localparam int REM_W = OUT_W + 3;

  logic [PAD_W-1:0] stage_rest[OUT_W+1];
  logic [REM_W-1:0] stage_rem [OUT_W+1];
  logic [OUT_W-1:0] stage_root[OUT_W+1];

  assign stage_rest[0] = PAD_W'(radicand_i);
  assign stage_rem[0]  = '0;
  assign stage_root[0] = '0;

  for (genvar s = 0; s < OUT_W; s++) begin : g_stage
    logic [REM_W-1:0] partial;
    logic [REM_W-1:0] trial;
    logic [  REM_W:0] difference;

    // Bring down two bits and try the next root bit
    assign partial    = {stage_rem[s][REM_W-3:0], stage_rest[s][PAD_W-1-:2]};
    assign trial      = REM_W'({stage_root[s], 2'b01});
    assign difference = {1'b0, partial} - {1'b0, trial};

    always_ff @(posedge clk) begin
      stage_rest[s+1] <= stage_rest[s] << 2;
      if (!difference[REM_W]) begin
        stage_rem[s+1]  <= difference[REM_W-1:0];
        stage_root[s+1] <= {stage_root[s][OUT_W-2:0], 1'b1};
      end else begin
        stage_rem[s+1]  <= partial;
        stage_root[s+1] <= {stage_root[s][OUT_W-2:0], 1'b0};
      end
    end
  end

  assign root_o = stage_root[OUT_W];

endmodule
