// High-voltage fault clamp synchronizer

module kdb_tx_fault_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic hv_fault,
    output logic clear_n,
    output logic fault
);

  logic [STAGES-1:0] level_chain;
  logic [STAGES-1:0] release_chain;
  logic              clear_source_n;

  // Synchronize the fault level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_chain <= '0;
    end else begin
      level_chain <= {level_chain[STAGES-2:0], hv_fault};
    end
  end

  assign fault = level_chain[STAGES-1];

  // Assert the clear at once on a fault or reset
  // The release chain shifts in the inverted synchronized level, so the clear
  // also outlasts a fault pulse shorter than a clock that the level chain
  // catches after the raw input has dropped. Only asynchronous inputs reach
  // the clear itself, which keeps a flop of this clock off its reset pin.
  assign clear_source_n = rst_n & ~hv_fault;

  always_ff @(posedge clk or negedge clear_source_n) begin
    if (!clear_source_n) begin
      release_chain <= '0;
    end else begin
      release_chain <= {release_chain[STAGES-2:0], ~fault};
    end
  end

  assign clear_n = release_chain[STAGES-1];

`ifndef SYNTHESIS
  initial
    assert (STAGES >= 2)
    else $error("kdb_tx_fault_sync needs at least two stages");

  a_clear_follows_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> !clear_n)
  else $error("clear released while the synchronized fault is high");

  a_release_after_level :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(clear_n) |-> $past(!fault))
  else $error("clear released without the fault level low");
`endif

endmodule
