// Transmit element channel

module kdb_tx_fire_channel
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG,
    localparam int RUNS = CFG.runs,
    localparam int INDEX_W = RUN_IDX_W + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start_i,
    input  logic                        clamp_i,
    input  logic                        enable_i,
    input  logic                        delay_zero_i,
    input  logic        [  DELAY_W-1:0] delay_minus_one_i,
    input  kdb_tx_run_t [     RUNS-1:0] event_wave_i,
    input  logic        [ON_TIME_W-1:0] on_time_i,
    output logic                        drive_p_o,
    output logic                        drive_n_o,
    output logic                        live_o,
    output logic                        continuing_o,
    output logic                        on_time_hit_o
);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_COUNT,
    STATE_PLAY
  } state_e;

  localparam logic [INDEX_W-1:0] FIRST_FETCH = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] COUNT_FETCH = INDEX_W'(1);

  state_e                        state_q;
  logic          [  DELAY_W-1:0] count_q;
  kdb_tx_level_e                 level_q;
  kdb_tx_run_t                   next_run_q;
  logic          [  INDEX_W-1:0] index_q;
  logic          [ON_TIME_W-1:0] driven_q;
  logic                          exceeded_q;

  // Take the first two runs at the start
  kdb_tx_run_t                   first_run;
  kdb_tx_run_t                   second_run;
  logic                          empty;

  assign first_run  = event_wave_i[0];
  assign second_run = event_wave_i[1];
  assign empty      = first_run.level == LEVEL_END;

  // Read the run after the next one
  // Past run 63 the read returns the end code, so a waveform without one
  // closes after its last run like any other.
  kdb_tx_run_t fetched_run;

  always_comb begin
    fetched_run = event_wave_i[index_q[RUN_IDX_W-1:0]];
    if (index_q[RUN_IDX_W]) begin
      fetched_run.level = LEVEL_END;
    end
  end

  // Advance at the last clock of a delay or run
  logic advance;
  logic finish;

  assign advance      = state_q != STATE_IDLE && count_q == '0;
  assign finish       = advance && next_run_q.level == LEVEL_END;

  assign live_o       = state_q != STATE_IDLE;
  assign continuing_o = live_o && !finish;

  // Check the on-time limit of this clock
  logic driving;
  logic allowed;

  assign driving = state_q == STATE_PLAY && (level_q == LEVEL_POS || level_q == LEVEL_NEG);
  assign allowed = driven_q != on_time_i;

  // Step the delay count and the runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= STATE_IDLE;
      count_q    <= '0;
      level_q    <= LEVEL_CLAMP;
      next_run_q <= '{level: LEVEL_END, length: '0};
      index_q    <= '0;
      driven_q   <= '0;
      exceeded_q <= 1'b0;
    end else if (clamp_i) begin
      state_q <= STATE_IDLE;
      level_q <= LEVEL_CLAMP;
    end else if (start_i) begin
      driven_q   <= '0;
      exceeded_q <= 1'b0;
      if (!enable_i || empty) begin
        state_q <= STATE_IDLE;
        level_q <= LEVEL_CLAMP;
      end else if (delay_zero_i) begin
        state_q    <= STATE_PLAY;
        count_q    <= DELAY_W'(first_run.length);
        level_q    <= first_run.level;
        next_run_q <= second_run;
        index_q    <= FIRST_FETCH;
      end else begin
        state_q    <= STATE_COUNT;
        count_q    <= delay_minus_one_i;
        level_q    <= LEVEL_CLAMP;
        next_run_q <= first_run;
        index_q    <= COUNT_FETCH;
      end
    end else begin
      if (finish) begin
        state_q <= STATE_IDLE;
        level_q <= LEVEL_CLAMP;
      end else if (advance) begin
        state_q    <= STATE_PLAY;
        count_q    <= DELAY_W'(next_run_q.length);
        level_q    <= next_run_q.level;
        next_run_q <= fetched_run;
        index_q    <= index_q + 1'b1;
      end else if (live_o) begin
        count_q <= count_q - 1'b1;
      end
      if (driving && allowed) begin
        driven_q <= driven_q + 1'b1;
      end
      if (driving && !allowed) begin
        exceeded_q <= 1'b1;
      end
    end
  end

  // Form the pulser code of this clock
  assign drive_p_o     = driving && allowed && level_q == LEVEL_POS;
  assign drive_n_o     = driving && allowed && level_q == LEVEL_NEG;
  assign on_time_hit_o = driving && !exceeded_q && driven_q == on_time_i;

`ifndef SYNTHESIS
  a_code_exclusive :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(drive_p_o && drive_n_o))
  else $error("channel drove both rails");

  a_play_level :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) state_q == STATE_PLAY |-> level_q != LEVEL_END)
  else $error("channel plays the end code");

  a_idle_clamped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) state_q == STATE_IDLE |-> level_q == LEVEL_CLAMP)
  else $error("idle channel holds a level");

  a_clamp_idles :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) clamp_i |=> state_q == STATE_IDLE && !drive_p_o && !drive_n_o)
  else $error("channel active after a clamp");

  a_fetch_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) live_o |-> int'(index_q) <= RUNS + 1)
  else $error("run index past the table");

  a_exceeded_quiet :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) exceeded_q |-> !drive_p_o && !drive_n_o)
  else $error("channel drove past its on-time limit");
`endif

endmodule
