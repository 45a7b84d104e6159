// Reset synchronizer

module kdb_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] chain;

  // Assert and release after STAGES edges
  // The chain samples rst_n like any other asynchronous input and has no
  // clear of its own, so the block's reset changes only at a clock edge in
  // both directions. An output that a neighbour samples in its own reset
  // domain then never changes between edges.
  always_ff @(posedge clk) begin
    chain <= {chain[STAGES-2:0], rst_n};
  end

  assign rst_sync_n = chain[STAGES-1];

`ifndef SYNTHESIS
  initial assert (STAGES >= 2)
  else $error("kdb_rst_sync needs at least two stages");

  property p_release_sync;
    @(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, STAGES);
  endproperty
  a_release_sync :
  assert property (p_release_sync)
  else $error("reset released without a full synchronizer delay");

  property p_assert_sync;
    @(posedge clk) $fell(rst_sync_n) |-> !$past(rst_n, STAGES);
  endproperty
  a_assert_sync :
  assert property (p_assert_sync)
  else $error("reset asserted without a full synchronizer delay");
`endif

endmodule
