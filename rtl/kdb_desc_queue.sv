// Two-entry descriptor queue

module kdb_desc_queue #(
    parameter type desc_t = kdb_pkg::kdb_desc_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        push_i,
    input  desc_t       desc_i,
    input  logic        pop_i,
    input  logic        flush_i,
    output logic  [1:0] count_o,
    output desc_t       head_o,
    output logic  [1:0] valid_o,
    output desc_t       entry_o[2]
);

  localparam int DEPTH = 2;

  logic  [1:0] count_q;
  desc_t       entry_q      [DEPTH];
  logic  [1:0] count_popped;

  // Pop first, then push, then flush
  assign count_popped = count_q - 2'(pop_i && count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_popped + 2'(push_i);
    end
  end

  // Entries hold no control state, so they are left out of reset
  always_ff @(posedge clk) begin
    if (pop_i && count_q != '0) begin
      entry_q[0] <= entry_q[1];
    end
    if (push_i) begin
      entry_q[count_popped[0]] <= desc_i;
    end
  end

  assign count_o = count_q;
  assign head_o  = entry_q[0];
  assign valid_o = {count_q == 2'd2, count_q != 2'd0};
  assign entry_o = entry_q;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count_q <= 2'(DEPTH))
  else $error("descriptor queue over two entries");

  a_push_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push_i |-> count_q < 2'(DEPTH))
  else $error("push into a full descriptor queue");
`endif

endmodule
