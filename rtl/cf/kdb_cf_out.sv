// Output FIFO and stream master

module kdb_cf_out
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG   = KDB_CF_CFG,
    parameter type         est_t = kdb_cf_est_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  est_t                   est_i,
    output logic                   credit_return_o,
    output logic                   delivered_o,
    output logic                   empty_o,
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [      OUT_W-1:0] m_axis_tdata,
    output logic [     SLOT_W-1:0] m_axis_tid,
    output logic [OUT_TUSER_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast
);

  localparam int DEPTH = CFG.fifo_depth;
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  typedef struct packed {
    logic [OUT_W-1:0]  data;
    logic [SLOT_W-1:0] slot;
    logic              slot_first;
    logic              slot_last;
    logic              ens_first;
    logic              ens_last;
  } entry_t;

  logic                   push;
  logic                   pop;
  logic   [POINTER_W-1:0] write_pointer;
  logic   [POINTER_W-1:0] read_pointer;
  logic   [   FILL_W-1:0] fill;
  logic   [   FILL_W-1:0] fill_next;
  entry_t                 head;

  assign push = est_i.valid;
  assign pop  = m_axis_tvalid && m_axis_tready;

  // Keep the entries in flops, because the FIFO writes and reads in the same
  // cycle and the kit's macros are single-port and far larger than 64 words
  entry_t [DEPTH-1:0] entries;

  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_pointer] <= '{
          data: OUT_W'(est_i.data),
          slot: est_i.slot,
          slot_first: est_i.slot_first,
          slot_last: est_i.slot_last,
          ens_first: est_i.ens_first,
          ens_last: est_i.ens_last
      };
    end
  end

  // Advance the pointers and the fill
  assign fill_next = fill + FILL_W'(push) - FILL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      fill          <= '0;
      m_axis_tvalid <= 1'b0;
    end else begin
      if (push) begin
        write_pointer <= write_pointer == LAST_ENTRY ? '0 : write_pointer + POINTER_W'(1);
      end
      if (pop) begin
        read_pointer <= read_pointer == LAST_ENTRY ? '0 : read_pointer + POINTER_W'(1);
      end
      fill          <= fill_next;
      m_axis_tvalid <= fill_next != '0;
    end
  end

  // Present the oldest entry
  assign head         = entries[read_pointer];
  assign m_axis_tdata = head.data;
  assign m_axis_tid   = head.slot;
  assign m_axis_tuser = {head.ens_first, head.slot_first};
  assign m_axis_tlast = head.slot_last;
  assign empty_o      = !m_axis_tvalid;

  // Return a credit for every beat that leaves, and mark an ensemble's last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_return_o <= 1'b0;
      delivered_o     <= 1'b0;
    end else begin
      credit_return_o <= pop;
      delivered_o     <= pop && head.ens_last;
    end
  end

`ifndef SYNTHESIS
  // The credits keep the FIFO from overflowing
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push |-> fill < FILL_W'(DEPTH))
  else $error("output FIFO written while full");

  a_fill_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fill <= FILL_W'(DEPTH))
  else $error("output FIFO fill out of range");

  a_valid_fill :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axis_tvalid == (fill != '0))
  else $error("output valid disagrees with the fill");

  // A beat once offered stays, unchanged, until it is taken
  logic [OUT_W+SLOT_W+OUT_TUSER_W:0] beat;
  assign beat = {m_axis_tdata, m_axis_tid, m_axis_tuser, m_axis_tlast};

  a_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      beat
  ))
  else $error("output beat changed before it was taken");

  a_control_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {m_axis_tvalid, credit_return_o, delivered_o}
  ))
  else $error("output stream control unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axis_tvalid |-> !$isunknown(beat))
  else $error("output beat unknown");

  if (DEPTH < 2) begin : g_depth_check
    $error("kdb_cf_out needs a FIFO of at least two beats");
  end
`endif

endmodule
