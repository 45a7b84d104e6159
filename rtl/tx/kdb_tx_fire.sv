// Transmit fire unit

module kdb_tx_fire
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG,
    parameter type ctrl_t = kdb_tx_fire_ctrl_t,
    parameter type status_t = kdb_tx_fire_status_t,
    parameter type wr_t = kdb_tx_delay_wr_t,
    parameter type evt_t = kdb_tx_evt_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          clear_n,
    input  wr_t                                           delay_wr_i,
    input  ctrl_t                                         ctrl_i,
    output status_t                                       status_o,
    input  kdb_tx_run_t [CFG.waveforms-1:0][CFG.runs-1:0] wave_i,
    input  logic        [    ON_TIME_W-1:0]               on_time_i,
    output logic        [ CFG.elements-1:0]               tx_p,
    output logic        [ CFG.elements-1:0]               tx_n,
    output logic                                          tx_active,
    output logic                                          active_o,
    output evt_t                                          evt_o
);

  localparam int ELEMENTS = CFG.elements;
  localparam int RUNS = CFG.runs;

  // Store the shadow delay set
  // The delay is stored less one, so that a channel loads its count without
  // an adder on the start path.
  logic [ELEMENTS-1:0]              shadow_enable_q;
  logic [ELEMENTS-1:0]              shadow_zero_q;
  logic [ELEMENTS-1:0][DELAY_W-1:0] shadow_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_enable_q <= '0;
    end else if (delay_wr_i.valid) begin
      shadow_enable_q[delay_wr_i.index] <= delay_wr_i.enable;
    end
  end

  always_ff @(posedge clk) begin
    if (delay_wr_i.valid) begin
      shadow_zero_q[delay_wr_i.index]  <= delay_wr_i.delay == '0;
      shadow_delay_q[delay_wr_i.index] <= delay_wr_i.delay - 1'b1;
    end
  end

  // Select the event's waveform and limit
  // The channels load one cycle after the start, from these registers, so
  // that the waveform select never fans out to every channel in one cycle.
  // The on-time limit is taken with the load, so that a write to it never
  // splits one event between two limits.
  logic                        clamp;
  logic                        start_q;
  kdb_tx_run_t [     RUNS-1:0] event_wave_q;
  logic        [ON_TIME_W-1:0] event_on_time_q;

  assign clamp = ctrl_i.clamp;

  always_ff @(posedge clk) begin
    if (ctrl_i.start) begin
      event_wave_q <= wave_i[ctrl_i.waveform];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q         <= 1'b0;
      event_on_time_q <= '1;
    end else begin
      start_q <= ctrl_i.start && !clamp;
      if (start_q) begin
        event_on_time_q <= on_time_i;
      end
    end
  end

  // Run the element channels
  logic [ELEMENTS-1:0] drive_p;
  logic [ELEMENTS-1:0] drive_n;
  logic [ELEMENTS-1:0] live;
  logic [ELEMENTS-1:0] continuing;
  logic [ELEMENTS-1:0] on_time_hit;

  for (genvar element = 0; element < ELEMENTS; element++) begin : g_channel
    kdb_tx_fire_channel #(
        .CFG(CFG)
    ) u_channel (
        .clk              (clk),
        .rst_n            (rst_n),
        .start_i          (start_q),
        .clamp_i          (clamp),
        .enable_i         (shadow_enable_q[element]),
        .delay_zero_i     (shadow_zero_q[element]),
        .delay_minus_one_i(shadow_delay_q[element]),
        .event_wave_i     (event_wave_q),
        .on_time_i        (event_on_time_q),
        .drive_p_o        (drive_p[element]),
        .drive_n_o        (drive_n[element]),
        .live_o           (live[element]),
        .continuing_o     (continuing[element]),
        .on_time_hit_o    (on_time_hit[element])
    );
  end

  // Flag the on-time limit
  logic on_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_time_q <= 1'b0;
    end else begin
      on_time_q <= !clamp && |on_time_hit;
    end
  end

  // Drive the pulser and activity outputs
  // These flops take only the fault clamp's clear, which reset also drives,
  // so that a fault clears them without a clock edge.
  always_ff @(posedge clk or negedge clear_n) begin
    if (!clear_n) begin
      tx_p      <= '0;
      tx_n      <= '0;
      tx_active <= 1'b0;
    end else begin
      tx_p      <= clamp ? '0 : drive_p;
      tx_n      <= clamp ? '0 : drive_n;
      tx_active <= !clamp && |live;
    end
  end

  // Copy tx_active for the sequencer and the register file
  // The copy takes the unit reset instead of the fault clamp's clear, so it
  // changes only at clock edges. Through a fault it stays high until the
  // halt's clamp reaches the unit.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= !clamp && |live;
    end
  end

  assign active_o = active_q;

  // Report status and events
  always_comb begin
    status_o            = '0;
    status_o.idle       = !(|live) && !active_q;
    status_o.busy_error = start_q && |continuing;
  end

  always_comb begin
    evt_o                    = '0;
    evt_o.flag[FLAG_ON_TIME] = on_time_q;
  end

`ifndef SYNTHESIS
  a_never_both :
  assert property (@(posedge clk) (tx_p & tx_n) == '0)
  else $error("tx_p and tx_n high together");

  a_clamp_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      clamp |=> tx_p == '0 && tx_n == '0 && !tx_active)
  else $error("output driven after a clamp");

  a_clear_quiet :
  assert property (@(posedge clk) !clear_n |-> tx_p == '0 && tx_n == '0 && !tx_active)
  else $error("output driven under the fault clear");

  // Allow the edge at which clear_n is first seen high, because the port
  // flops are held clear up to that edge and load only at the next one.
  a_active_while_playing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      |live && !clamp |=> tx_active || !clear_n || !$past(clear_n))
  else $error("tx_active low while a channel plays");

  a_active_copy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) clear_n && $past(clear_n) |-> active_q == tx_active)
  else $error("tx_active copy apart from the port outside the fault clear");

  a_drive_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (tx_p | tx_n) != '0 |-> tx_active)
  else $error("element driven outside tx_active");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      status_o.idle |-> tx_p == '0 && tx_n == '0 && !tx_active)
  else $error("idle reported while an output is driven");

  a_shadow_index :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      delay_wr_i.valid |-> int'(delay_wr_i.index) < ELEMENTS)
  else $error("shadow write past the last element");
`endif

endmodule
