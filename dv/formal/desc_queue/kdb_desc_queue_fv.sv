// Descriptor queue formal harness

module kdb_desc_queue_fv #(
    parameter int SEQ_W  = 3,
    parameter int DATA_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_req_i,
    input logic [DATA_W-1:0] data_i,
    input logic              pop_i,
    input logic              flush_i
);

  localparam int DEPTH = 2;

  // Narrow descriptor
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [DATA_W-1:0] data;
  } fv_desc_t;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Push gate of the register file
  logic                 push;
  logic                 refused;
  logic     [      1:0] count;
  fv_desc_t             desc;
  fv_desc_t             head;
  logic     [      1:0] valid;
  fv_desc_t             entry      [DEPTH];
  logic     [SEQ_W-1:0] push_seq_q;
  logic     [SEQ_W-1:0] pop_seq_q;

  assign push    = push_req_i && count != 2'(DEPTH);
  assign refused = push_req_i && count == 2'(DEPTH);
  assign desc    = '{seq: push_seq_q, data: data_i};

  kdb_desc_queue #(
      .desc_t(fv_desc_t)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push),
      .desc_i (desc),
      .pop_i  (pop_i),
      .flush_i(flush_i),
      .count_o(count),
      .head_o (head),
      .valid_o(valid),
      .entry_o(entry)
  );

  // Reference queue: pop first, then push, then flush
  fv_desc_t       model_q       [DEPTH];
  logic     [1:0] model_count_q;
  logic           popped;

  assign popped = pop_i && model_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      push_seq_q    <= '0;
      pop_seq_q     <= '0;
    end else begin
      if (push) begin
        push_seq_q <= push_seq_q + 1'b1;
      end
      if (flush_i) begin
        model_count_q <= '0;
        pop_seq_q     <= push_seq_q + SEQ_W'(push);
      end else begin
        model_count_q <= model_count_q - 2'(popped) + 2'(push);
        if (popped) begin
          pop_seq_q <= pop_seq_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (popped) begin
      model_q[0] <= model_q[1];
    end
    if (push) begin
      model_q[model_count_q-2'(popped)] <= desc;
    end
  end

  // Previous cycle
  logic           past_q = 1'b0;
  logic           flush_q;
  logic           hold_q;
  logic     [1:0] count_q;
  fv_desc_t       entry_q       [DEPTH];

  always_ff @(posedge clk) begin
    past_q  <= rst_n;
    flush_q <= flush_i;
    hold_q  <= refused && !pop_i && !flush_i;
    count_q <= count;
    entry_q <= entry;
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_count_max : assert (count <= 2'(DEPTH));
      a_count_model : assert (count == model_count_q);
      a_valid : assert (valid == {count == 2'd2, count != 2'd0});
      a_order : assert (!(pop_i && count != '0) || head.seq == pop_seq_q);
      a_pop_data : assert (!(pop_i && count != '0) || head == model_q[0]);
      a_entry0 : assert (count == '0 || entry[0] == model_q[0]);
      a_entry1 : assert (count != 2'd2 || entry[1] == model_q[1]);
      a_seq_span : assert (SEQ_W'(push_seq_q - pop_seq_q) == SEQ_W'(count));
      a_seq_head : assert (count == '0 || entry[0].seq == pop_seq_q);
      a_seq_next : assert (count != 2'd2 || entry[1].seq == SEQ_W'(pop_seq_q + 1'b1));
      if (past_q) begin
        a_flush_empty : assert (!flush_q || count == '0);
        a_refused_hold : assert (!hold_q || (count == count_q && entry == entry_q));
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_full : cover (count == 2'd2);
      c_refused : cover (refused && !pop_i && !flush_i);
      c_pop_full : cover (pop_i && count == 2'd2);
      c_push_pop_one : cover (push && pop_i && count == 2'd1);
      c_push_pop_empty : cover (push && pop_i && count == 2'd0);
      c_flush_full : cover (flush_i && count == 2'd2);
      c_flush_push : cover (flush_i && push);
      c_seq_wrap : cover (pop_i && count != '0 && head.seq == '1);
      c_hold_after : cover (past_q && hold_q);
      c_flush_after : cover (past_q && flush_q);
    end
  end

endmodule
