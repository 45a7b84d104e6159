// High-voltage fault clamp synchronizer

module kdb_tx_fault_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic rst_sync_n,
    input  logic hv_fault,
    output logic clear_n,
    output logic fault
);

  logic              catch_set;
  logic              caught;
  logic [STAGES-1:0] level_chain;
  logic [STAGES-1:0] release_chain;
  logic              clear_source_n;
  logic              pending;

  // Catch every pulse, however short
  // The set is gated with the block reset so that the two asynchronous
  // controls never overlap, which keeps simulation and the cell alike. The
  // block reset changes only at a clock edge, so the catch flop and the level
  // chain never clear between edges. The flop clears only at an edge where
  // the synchronized level is already high, so the first level flop has
  // sampled it as 1 by then.
  assign catch_set = hv_fault & rst_sync_n;

  always_ff @(posedge clk or negedge rst_sync_n or posedge catch_set) begin
    if (!rst_sync_n) begin
      caught <= 1'b0;
    end else if (catch_set) begin
      caught <= 1'b1;
    end else if (fault) begin
      caught <= 1'b0;
    end
  end

  // Synchronize the caught level
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      level_chain <= '0;
    end else begin
      level_chain <= {level_chain[STAGES-2:0], caught};
    end
  end

  assign fault = level_chain[STAGES-1];

  // Assert the clear at once on a fault or reset
  // The release chain holds while any flop from the catch flop onward is
  // high. caught changes asynchronously only while hv_fault also clears the
  // chain, so it is a synchronous input here. Only asynchronous inputs reach
  // the clear itself, which keeps a flop of this clock off its reset pin.
  assign clear_source_n = rst_n & ~hv_fault;
  assign pending = caught | (|level_chain);

  always_ff @(posedge clk or negedge clear_source_n) begin
    if (!clear_source_n) begin
      release_chain <= '0;
    end else begin
      release_chain <= {release_chain[STAGES-2:0], ~pending};
    end
  end

  assign clear_n = release_chain[STAGES-1];

`ifndef SYNTHESIS
  initial
    assert (STAGES >= 2)
    else $error("kdb_tx_fault_sync needs at least two stages");

  a_clear_follows_fault :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fault |-> !clear_n)
  else $error("clear released while the synchronized fault is high");

  a_release_after_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(clear_n) |-> $past(!fault))
  else $error("clear released without the fault level low");

  a_caught_reaches_level :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) caught |-> ##STAGES fault)
  else $error("caught fault did not reach the synchronized level");

  a_caught_holds :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1) caught && !fault |=> caught)
  else $error("caught fault dropped before the synchronized level rose");

  // Only a pulse caught with the chain empty is promised the full length. A
  // pulse caught in the last cycle of a level can drop the level for one cycle
  // and then raise it for a shorter time.
  a_level_length :
  assert property (@(posedge clk) disable iff (rst_sync_n !== 1'b1)
      caught && level_chain == '0 |-> ##STAGES fault [* STAGES + 1])
  else $error("synchronized fault level shorter than STAGES + 1 cycles");

  a_clear_while_pending :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pending |-> !clear_n)
  else $error("clear released while a fault is still in the synchronizer");
`endif

endmodule
