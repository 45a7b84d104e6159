// Descriptor queue properties in the simulator

`timescale 1ns / 1ps

module tb_kdb_desc_queue_sva;

  localparam int SEQ_W = 3;
  localparam int DATA_W = 2;
  localparam int DEPTH = 2;
  localparam int CYCLES = 20000;
  localparam int REPORT_EVERY = 5000;

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [DATA_W-1:0] data;
  } sva_desc_t;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              push_req = 1'b0;
  logic [DATA_W-1:0] data = '0;
  logic              pop = 1'b0;
  logic              flush = 1'b0;

  always #1 clk = ~clk;

  // Push gate of the register file
  logic                  push;
  logic                  refused;
  logic      [      1:0] count;
  sva_desc_t             desc;
  sva_desc_t             head;
  logic      [      1:0] valid;
  sva_desc_t             entry      [DEPTH];
  logic      [SEQ_W-1:0] push_seq_q;
  logic      [SEQ_W-1:0] pop_seq_q;

  assign push    = push_req && count != 2'(DEPTH);
  assign refused = push_req && count == 2'(DEPTH);
  assign desc    = '{seq: push_seq_q, data: data};

  kdb_desc_queue #(
      .desc_t(sva_desc_t)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (push),
      .desc_i (desc),
      .pop_i  (pop),
      .flush_i(flush),
      .count_o(count),
      .head_o (head),
      .valid_o(valid),
      .entry_o(entry)
  );

  // Reference queue
  sva_desc_t       model_q       [DEPTH];
  logic      [1:0] model_count_q;
  logic            popped;

  assign popped = pop && model_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      push_seq_q    <= '0;
      pop_seq_q     <= '0;
    end else begin
      if (push) begin
        push_seq_q <= push_seq_q + 1'b1;
      end
      if (flush) begin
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

  // Properties
  int fails = 0;

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'(DEPTH))
  else begin
    fails++;
    $error("a_count_max: count %0d", count);
  end

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q)
  else begin
    fails++;
    $error("a_count_model: count %0d, expected %0d", count, model_count_q);
  end

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid == {count == 2'd2, count != 2'd0})
  else begin
    fails++;
    $error("a_valid: valid %b with count %0d", valid, count);
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && count != '0 |-> head.seq == pop_seq_q)
  else begin
    fails++;
    $error("a_order: popped push %0d, expected push %0d", head.seq, pop_seq_q);
  end

  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) pop && count != '0 |-> head == model_q[0])
  else begin
    fails++;
    $error("a_pop_data: head %h, expected %h", head, model_q[0]);
  end

  a_push_lands :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop && !flush |=> count == $past(
      count
  ) + 1'b1 && entry[$past(
      count
  )] == $past(
      desc
  ))
  else begin
    fails++;
    $error("a_push_lands: pushed descriptor not at the tail");
  end

  a_pop_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && count == 2'd2 && !push && !flush |=> count == 2'd1 && head == $past(
      entry[1]
  ))
  else begin
    fails++;
    $error("a_pop_shift: second entry did not move to the head");
  end

  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0)
  else begin
    fails++;
    $error("a_flush_empty: count %0d after a flush", count);
  end

  a_refused_hold :
  assert property (@(posedge clk) disable iff (!rst_n) refused && !pop && !flush |=> $stable(
      count
  ) && $stable(
      entry[0]
  ) && $stable(
      entry[1]
  ))
  else begin
    fails++;
    $error("a_refused_hold: a refused push changed the queue");
  end

  // Reachability
  int hits[8];

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == 2'd2) hits[0]++;
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused && !pop && !flush) hits[1]++;
  c_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) pop && count == 2'd2) hits[2]++;
  c_push_pop_one :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop && count == 2'd1) hits[3]++;
  c_push_pop_empty :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop && count == 2'd0) hits[4]++;
  c_flush_full :
  cover property (@(posedge clk) disable iff (!rst_n) flush && count == 2'd2) hits[5]++;
  c_flush_push :
  cover property (@(posedge clk) disable iff (!rst_n) flush && push) hits[6]++;
  c_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) pop && count != '0 && head.seq == '1)
    hits[7]++;

  // Random stimulus
  initial begin
    int unreached;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CYCLES; cycle++) begin
      @(negedge clk);
      push_req = $urandom_range(0, 99) < 50;
      pop      = $urandom_range(0, 99) < 40;
      flush    = $urandom_range(0, 99) < 4;
      data     = DATA_W'($urandom);
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (cycle % REPORT_EVERY == 0) begin
        $display("desc_queue: %0d of %0d cycles, %0d assertion failures", cycle, CYCLES, fails);
      end
    end
    @(negedge clk);
    unreached = 0;
    foreach (hits[i]) begin
      if (hits[i] == 0) begin
        unreached++;
        $error("cover %0d never reached", i);
      end
    end
    $display("desc_queue: covers reached %0d of %0d", $size(hits) - unreached, $size(hits));
    $display("%0d passed, %0d failed", (fails == 0 && unreached == 0) ? 1 : 0,
             (fails == 0 && unreached == 0) ? 0 : 1);
    $finish;
  end

endmodule
