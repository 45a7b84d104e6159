// Reset synchronizer

module kdb_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] chain;

  // Assert at once, release after STAGES edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain[STAGES-1];

`ifndef SYNTHESIS
  initial assert (STAGES >= 2)
  else $error("kdb_rst_sync needs at least two stages");

  property p_release_sync;
    @(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, STAGES - 1);
  endproperty
  a_release_sync :
  assert property (p_release_sync)
  else $error("reset released without a full synchronizer delay");
`endif

endmodule
