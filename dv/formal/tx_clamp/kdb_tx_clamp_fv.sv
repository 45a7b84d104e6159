// Transmit fault clamp formal harness

module kdb_tx_clamp_fv
  import kdb_tx_pkg::*;
#(
    parameter int ELEMENTS = 2
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               hv_fault,
    input kdb_tx_delay_wr_t                                   delay_wr,
    input kdb_tx_fire_ctrl_t                                  fire_ctrl,
    input kdb_tx_run_t      [KDB_TX_CFG.waveforms-1:0][KDB_TX_CFG.runs-1:0] wave,
    input logic             [ON_TIME_W-1:0]                   on_time
);

  localparam kdb_tx_cfg_t CFG = '{
      elements: ELEMENTS,
      pages: KDB_TX_CFG.pages,
      events: KDB_TX_CFG.events,
      waveforms: KDB_TX_CFG.waveforms,
      runs: KDB_TX_CFG.runs,
      instances: KDB_TX_CFG.instances
  };

  // Reset at the first step
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Shadow writes name an element of this build
  always_comb begin
    assume (!delay_wr.valid || int'(delay_wr.index) < ELEMENTS);
  end

  // Units as the top level connects them
  logic                rst_sync_n;
  logic                clear_n;
  logic                fault;
  logic [ELEMENTS-1:0] tx_p;
  logic [ELEMENTS-1:0] tx_n;
  logic                tx_active;
  kdb_tx_fire_status_t fire_status;
  kdb_tx_evt_t         fire_evt;

  kdb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  kdb_tx_fault_sync u_fault_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .hv_fault  (hv_fault),
      .clear_n   (clear_n),
      .fault     (fault)
  );

  kdb_tx_fire #(
      .CFG(CFG)
  ) u_fire (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .clear_n   (clear_n),
      .delay_wr_i(delay_wr),
      .ctrl_i    (fire_ctrl),
      .status_o  (fire_status),
      .wave_i    (wave),
      .on_time_i (on_time),
      .tx_p      (tx_p),
      .tx_n      (tx_n),
      .tx_active (tx_active),
      .evt_o     (fire_evt)
  );

  // Properties at every step, between clock edges included
  always_comb begin
    if (!init_q) begin
      a_never_both : assert ((tx_p & tx_n) == '0);
      a_fault_clear : assert (!hv_fault || !clear_n);
      a_fault_quiet : assert (!hv_fault || (tx_p == '0 && tx_n == '0 && !tx_active));
      a_clear_quiet : assert (clear_n || (tx_p == '0 && tx_n == '0 && !tx_active));
      a_reset_quiet : assert (rst_n || (tx_p == '0 && tx_n == '0 && !tx_active));
    end
  end

  // Reachability
  logic fault_seen_q = 1'b0;
  logic driving_q = 1'b0;

  always_ff @(posedge clk) begin
    driving_q <= tx_p != '0;
    if (hv_fault) begin
      fault_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (!init_q) begin
      c_drive_p : cover (tx_p[0] && clear_n);
      c_drive_n : cover (tx_n[1] && clear_n);
      c_fault_while_driving : cover (hv_fault && driving_q);
      c_release : cover (clear_n && rst_n && fault_seen_q);
    end
  end

endmodule
