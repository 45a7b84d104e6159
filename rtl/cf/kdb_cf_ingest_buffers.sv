// Color-flow buffer ownership

module kdb_cf_ingest_buffers
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type ens_t = kdb_cf_ens_t,
    parameter type full_t = kdb_cf_full_t,
    parameter type read_ctl_t = kdb_cf_read_ctl_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start_i,
    input  logic                            start_buffer_i,
    input  ens_t                            start_ens_i,
    input  logic                            fault_i,
    input  logic              [ SLOT_W-1:0] fault_slot_i,
    input  logic                            complete_i,
    input  logic                            abort_i,
    input  read_ctl_t                       read_ctl_i,
    output kdb_cf_buf_state_e [BUFFERS-1:0] state_o,
    output logic              [BUFFERS-1:0] free_o,
    output full_t                           full_o
);

  // Buffer states and the buffers in use
  kdb_cf_buf_state_e [BUFFERS-1:0] state_q;
  kdb_cf_buf_state_e [BUFFERS-1:0] state_d;
  logic                            filling_q;
  logic                            reading_q;
  logic                            offer_q;
  logic                            offer_d;

  always_comb begin
    state_d = state_q;

    if (read_ctl_i.release_buffer) begin
      state_d[reading_q] = BUF_FREE;
    end

    if (read_ctl_i.take) begin
      state_d[offer_q] = BUF_READING;
    end

    if (start_i) begin
      state_d[start_buffer_i] = BUF_FILLING;
    end else if (complete_i) begin
      state_d[filling_q] = BUF_FULL;
    end else if (abort_i) begin
      state_d[filling_q] = BUF_FREE;
    end

    // Keep offering the older full buffer
    offer_d = state_d[offer_q] == BUF_FULL ? offer_q : !offer_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= {BUFFERS{BUF_FREE}};
      filling_q <= 1'b0;
      reading_q <= 1'b0;
      offer_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      offer_q <= offer_d;
      if (start_i) begin
        filling_q <= start_buffer_i;
      end
      if (read_ctl_i.take) begin
        reading_q <= offer_q;
      end
    end
  end

  // Settings and slot fault bits of each buffer
  ens_t [BUFFERS-1:0]                ens_q;
  logic [BUFFERS-1:0][SLOTS_MAX-1:0] fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else if (start_i) begin
      fault_q[start_buffer_i] <= fault_i ? SLOTS_MAX'(1) << fault_slot_i : '0;
    end else if (fault_i) begin
      fault_q[filling_q][fault_slot_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      ens_q[start_buffer_i] <= start_ens_i;
    end
  end

  // Offer the oldest full buffer
  always_comb begin
    full_o        = '0;
    full_o.valid  = state_q[offer_q] == BUF_FULL;
    full_o.buffer = offer_q;
    full_o.ens    = ens_q[offer_q];
    full_o.fault  = fault_q[offer_q];
  end

  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      free_o[buffer] = state_q[buffer] == BUF_FREE;
    end
  end

  assign state_o = state_q;

`ifndef SYNTHESIS
  logic unused_cfg;

  assign unused_cfg = ^CFG;

  a_take_full :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read_ctl_i.take |-> full_o.valid)
  else $error("reader took a buffer that is not full");

  a_take_one :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_ctl_i.take && !read_ctl_i.release_buffer |-> state_q[!offer_q] != BUF_READING)
  else $error("reader took a second buffer while reading one");

  a_release_reading :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_ctl_i.release_buffer |-> state_q[reading_q] == BUF_READING)
  else $error("reader released a buffer it was not reading");

  a_start_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      start_i |-> state_q[start_buffer_i] == BUF_FREE && state_q[!start_buffer_i] != BUF_FILLING)
  else $error("ensemble started on a buffer that is not free, or two buffers filling");

  a_filling :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (fault_i && !start_i) || complete_i || abort_i |-> state_q[filling_q] == BUF_FILLING)
  else $error("fault, completion or abort with no buffer filling");

  a_one_end :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(start_i && (complete_i || abort_i)))
  else $error("ensemble started and ended in one cycle");
`endif

endmodule
