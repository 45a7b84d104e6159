// Color-flow buffer reader

module kdb_cf_clutter_reader
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type full_t = kdb_cf_full_t,
    parameter type read_ctl_t = kdb_cf_read_ctl_t,
    parameter type rd_req_t = kdb_cf_rd_req_t,
    parameter type tag_t = kdb_cf_tag_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  full_t              full_i,
    output read_ctl_t          read_ctl_o,
    output rd_req_t            rd_req_o,
    input  logic               credit_return_i,
    output logic               beat_valid_o,
    output logic               beat_first_o,
    output logic               beat_last_o,
    output logic [ROUND_W-1:0] beat_round_o,
    output logic               beat_page_o,
    output tag_t               beat_tag_o,
    output logic               active_o
);

  localparam int CREDIT_W = $clog2(CFG.fifo_depth + 1);
  localparam int TAIL_W = W_W - 1;
  localparam int GAP_W = TAIL_W + N_W;

  // Ensemble being read
  logic                     active_q;
  logic                     done_q;
  logic                     buffer_q;
  logic [          N_W-1:0] rows_q;
  logic [          W_W-1:0] window_q;
  logic [      POWER_W-1:0] threshold_q;
  logic                     page_q;
  logic [    SLOTS_MAX-1:0] fault_q;
  logic [      ROUND_W-1:0] round_last_q;
  logic [       GATE_W-1:0] gate_last_q;
  logic [       SLOT_W-1:0] slot_last_q;
  logic [        GAP_W-1:0] gap_length_q;
  logic [        GAP_W-1:0] end_gap_q;
  logic                     ready_q;

  // Read position
  logic [      ROUND_W-1:0] round_q;
  logic [       GATE_W-1:0] gate_q;
  logic [       SLOT_W-1:0] slot_q;
  logic [       ADDR_W-1:0] addr_q;
  logic [        GAP_W-1:0] gap_q;
  logic [     CREDIT_W-1:0] credits_q;

  logic                     take;
  logic                     read;
  logic                     spend;
  logic                     mid_gate;
  logic                     round_last;
  logic                     gate_last;
  logic                     slot_last;
  logic                     buffer_last;
  logic [L_W+B_W-1:0]       slots;
  logic [      TAIL_W-1:0]  tail;
  logic [        GAP_W-1:0] gap_length;
  tag_t                     tag;

  assign take = ready_q && !active_q && full_i.valid;
  assign mid_gate = round_q != '0;
  assign read = active_q && !done_q && (mid_gate || (gap_q == '0 && credits_q != '0));
  assign spend = read && !mid_gate;

  assign round_last = round_q == round_last_q;
  assign gate_last = gate_q == gate_last_q;
  assign slot_last = slot_q == slot_last_q;
  assign buffer_last = round_last && gate_last && slot_last;

  // Size the offered ensemble
  assign slots = full_i.ens.lines * full_i.ens.beams;
  assign tail = TAIL_W'(full_i.ens.window >> 1);
  assign gap_length = tail * full_i.ens.rounds;

  // Take nothing in the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      done_q       <= 1'b0;
      buffer_q     <= 1'b0;
      rows_q       <= '0;
      window_q     <= '0;
      threshold_q  <= '0;
      page_q       <= 1'b0;
      fault_q      <= '0;
      round_last_q <= '0;
      gate_last_q  <= '0;
      slot_last_q  <= '0;
      gap_length_q <= '0;
      end_gap_q    <= '0;
    end else if (take) begin
      active_q     <= 1'b1;
      buffer_q     <= full_i.buffer;
      rows_q       <= full_i.ens.rows;
      window_q     <= full_i.ens.window;
      threshold_q  <= full_i.ens.threshold;
      page_q       <= full_i.ens.page;
      fault_q      <= full_i.fault;
      round_last_q <= ROUND_W'(full_i.ens.rounds - 1'b1);
      gate_last_q  <= GATE_W'(full_i.ens.gates - 1'b1);
      slot_last_q  <= SLOT_W'(slots - 1'b1);
      gap_length_q <= gap_length;
      end_gap_q    <= gap_length > GAP_W'(full_i.ens.rows) ? gap_length : GAP_W'(full_i.ens.rows);
    end else if (done_q && gap_q == '0) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (read && buffer_last) begin
      done_q <= 1'b1;
    end
  end

  // Walk the buffer one beat a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
      gate_q  <= '0;
      slot_q  <= '0;
      addr_q  <= '0;
      gap_q   <= '0;
    end else if (take) begin
      round_q <= '0;
      gate_q  <= '0;
      slot_q  <= '0;
      addr_q  <= '0;
      gap_q   <= '0;
    end else begin
      if (read) begin
        addr_q <= addr_q + 1'b1;
        if (!round_last) begin
          round_q <= round_q + 1'b1;
        end else begin
          round_q <= '0;
          if (!gate_last) begin
            gate_q <= gate_q + 1'b1;
          end else begin
            gate_q <= '0;
            slot_q <= slot_q + 1'b1;
          end
        end
      end

      // Hold off the next line for the window tail, and the next buffer
      // until the last gate's rows have left the holding register, because
      // its first gate can come with fewer rounds than they have rows
      if (read && buffer_last) begin
        gap_q <= end_gap_q;
      end else if (read && round_last && gate_last) begin
        gap_q <= gap_length_q;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // Count credits, a return may meet a spend
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(CFG.fifo_depth);
    end else if (credit_return_i && !spend) begin
      credits_q <= credits_q + 1'b1;
    end else if (!credit_return_i && spend) begin
      credits_q <= credits_q - 1'b1;
    end
  end

  // Build the gate tag
  always_comb begin
    tag            = '0;
    tag.slot       = slot_q;
    tag.line_first = gate_q == '0;
    tag.line_last  = gate_last;
    tag.ens_first  = slot_q == '0 && gate_q == '0;
    tag.ens_last   = slot_last && gate_last;
    tag.fault      = fault_q[slot_q];
    tag.rows       = rows_q;
    tag.window     = window_q;
    tag.threshold  = threshold_q;
  end

  always_comb begin
    read_ctl_o                = '0;
    read_ctl_o.take           = take;
    read_ctl_o.release_buffer = read && buffer_last;
    rd_req_o                  = '0;
    rd_req_o.re               = read;
    rd_req_o.buffer           = buffer_q;
    rd_req_o.addr             = addr_q;
  end

  assign beat_valid_o = read;
  assign beat_first_o = !mid_gate;
  assign beat_last_o  = round_last;
  assign beat_round_o = round_q;
  assign beat_page_o  = page_q;
  assign beat_tag_o   = tag;
  assign active_o     = active_q;

`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read_ctl_o.take |-> full_i.valid && !active_q)
  else $error("buffer taken while none is offered or one is being read");

  a_credit_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      credit_return_i && !spend |-> credits_q < CREDIT_W'(CFG.fifo_depth))
  else $error("credit returned past the output FIFO depth");

  a_start_with_credit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) spend |-> credits_q != '0)
  else $error("gate started without a credit");

  a_gate_whole :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read && !round_last |=> read)
  else $error("gate read broken off before its last beat");

  a_read_in_buffer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read |-> int'(addr_q) < CFG.capacity)
  else $error("read past the buffer capacity");

  a_release_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read_ctl_o.release_buffer |=> !read)
  else $error("read after the buffer release");

  a_lanes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      take |-> int'(full_i.ens.rows) <= CFG.lanes && full_i.ens.rows <= full_i.ens.rounds)
  else $error("more rows than lanes or rounds");
`endif

endmodule
