// Buffer reader formal harness

module kdb_cf_reader_fv
  import kdb_cf_pkg::*;
#(
    parameter int CAPACITY    = 64,
    parameter int MACRO_WORDS = 32,
    parameter int LANES       = 2,
    parameter int FIFO_DEPTH  = 4
) (
    input logic         clk,
    input logic         rst_n,
    input kdb_cf_full_t full_i,
    input logic         credit_return_i
);

  localparam kdb_cf_cfg_t CFG = '{
      capacity: CAPACITY,
      macro_words: MACRO_WORDS,
      lanes: LANES,
      fifo_depth: FIFO_DEPTH
  };
  localparam int TOTAL_W = ADDR_W + 1;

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

  // Reader
  kdb_cf_read_ctl_t               read_ctl;
  kdb_cf_rd_req_t                 rd_req;
  logic                           beat_valid;
  logic                           beat_first;
  logic                           beat_last;
  logic             [ROUND_W-1:0] beat_round;
  logic                           beat_page;
  kdb_cf_tag_t                    beat_tag;
  logic                           active;

  kdb_cf_clutter_reader #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .full_i         (full_i),
      .read_ctl_o     (read_ctl),
      .rd_req_o       (rd_req),
      .credit_return_i(credit_return_i),
      .beat_valid_o   (beat_valid),
      .beat_first_o   (beat_first),
      .beat_last_o    (beat_last),
      .beat_round_o   (beat_round),
      .beat_page_o    (beat_page),
      .beat_tag_o     (beat_tag),
      .active_o       (active)
  );

  // Buffer taken by the reader, the next address it must read and its size
  logic               held_q;
  logic               held_buffer_q;
  logic [ ADDR_W-1:0] next_addr_q;
  logic [TOTAL_W-1:0] total_q;
  logic [TOTAL_W-1:0] offered_total;

  assign offered_total = TOTAL_W'(full_i.ens.rounds * full_i.ens.lines * full_i.ens.beams
      * full_i.ens.gates);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= 1'b0;
      held_buffer_q <= 1'b0;
      next_addr_q   <= '0;
      total_q       <= '0;
    end else begin
      if (read_ctl.release_buffer) begin
        held_q <= 1'b0;
      end
      if (rd_req.re) begin
        next_addr_q <= next_addr_q + 1'b1;
      end
      if (read_ctl.take) begin
        held_q        <= 1'b1;
        held_buffer_q <= full_i.buffer;
        next_addr_q   <= '0;
        total_q       <= offered_total;
      end
    end
  end

  // The ingest offers a full buffer with a shape that the register file accepted, and
  // keeps offering it until it is taken
  kdb_cf_full_t full_q;
  logic         offered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= full_i.valid && !read_ctl.take;
    end
  end

  always_ff @(posedge clk) begin
    full_q <= full_i;
  end

  always_comb begin
    if (rst_n && full_i.valid) begin
      assume (full_i.ens.rounds >= N_W'(ROUNDS_MIN) && full_i.ens.rounds <= N_W'(ROUNDS_MAX));
      assume (full_i.ens.rows >= N_W'(ROUNDS_MIN) && full_i.ens.rows <= full_i.ens.rounds);
      assume (int'(full_i.ens.rows) <= LANES);
      assume (full_i.ens.lines >= L_W'(1) && full_i.ens.lines <= L_W'(LINES_MAX));
      assume (full_i.ens.beams >= B_W'(1) && full_i.ens.beams <= B_W'(BEAMS_MAX));
      assume (full_i.ens.gates >= D_W'(GATES_MIN) && full_i.ens.gates <= D_W'(GATES_MAX));
      assume (full_i.ens.window >= W_W'(1) && full_i.ens.window <= W_W'(WINDOW_MAX));
      assume (32'(full_i.ens.rounds) * 32'(full_i.ens.lines) * 32'(full_i.ens.beams)
          * 32'(full_i.ens.gates) <= CAPACITY);
      assume (!(held_q && full_i.buffer == held_buffer_q));
    end
    if (rst_n && offered_q) begin
      assume (full_i == full_q);
    end
    if (rst_n && credit_return_i) begin
      assume (int'(u_dut.credits_q) < FIFO_DEPTH);
    end
  end

  // Every gate of a taken buffer is read once, in address order, and the
  // buffer is released at its last read
  always_comb begin
    if (rst_n && !init_q) begin
      a_read_held : assert (!rd_req.re || (held_q && rd_req.buffer == held_buffer_q));
      a_read_order : assert (!rd_req.re || rd_req.addr == next_addr_q);
      a_read_range : assert (!rd_req.re || TOTAL_W'(next_addr_q) < total_q);
      a_release_last :
      assert (!read_ctl.release_buffer || (rd_req.re && TOTAL_W'(next_addr_q) + 1'b1 == total_q));
      a_last_released :
      assert (!(rd_req.re && TOTAL_W'(next_addr_q) + 1'b1 == total_q) || read_ctl.release_buffer);
      a_take_one : assert (!read_ctl.take || !held_q);
      a_take_full : assert (!read_ctl.take || full_i.valid);
    end
  end

  // Tie the reader's walk to the address it must read next
  logic [31:0] walked;
  logic [31:0] size;

  assign walked = (32'(u_dut.slot_q) * (32'(u_dut.gate_last_q) + 1) + 32'(u_dut.gate_q))
      * (32'(u_dut.round_last_q) + 1) + 32'(u_dut.round_q);
  assign size = (32'(u_dut.slot_last_q) + 1) * (32'(u_dut.gate_last_q) + 1)
      * (32'(u_dut.round_last_q) + 1);

  always_comb begin
    if (rst_n && !init_q) begin
      i_held : assert (held_q == (u_dut.active_q && !u_dut.done_q));
      if (held_q) begin
        i_buffer : assert (u_dut.buffer_q == held_buffer_q);
        i_addr : assert (u_dut.addr_q == next_addr_q);
        i_walked : assert (walked == 32'(next_addr_q));
        i_size : assert (size == 32'(total_q));
        i_round : assert (u_dut.round_q <= u_dut.round_last_q);
        i_gate : assert (u_dut.gate_q <= u_dut.gate_last_q);
        i_slot : assert (u_dut.slot_q <= u_dut.slot_last_q);
        i_next : assert (TOTAL_W'(next_addr_q) < total_q);
        i_round_last : assert (int'(u_dut.round_last_q) < ROUNDS_MAX);
        i_total : assert (int'(total_q) <= CAPACITY);
      end
      i_done : assert (!u_dut.done_q || u_dut.active_q);
      i_credits : assert (int'(u_dut.credits_q) <= FIFO_DEPTH);
    end
  end

  // Reach a release and a take right after it
  logic release_q;

  always_ff @(posedge clk) begin
    release_q <= read_ctl.release_buffer;
  end

  always_comb begin
    if (rst_n && !init_q) begin
      c_release : cover (read_ctl.release_buffer);
      c_take_after : cover (read_ctl.take && !init_q && u_dut.gap_length_q != '0);
      c_stall : cover (held_q && !rd_req.re && u_dut.credits_q == '0);
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{beat_valid, beat_first, beat_last, beat_round, beat_page, beat_tag,
      active, release_q};

endmodule
