// Color-flow clutter filter

module kdb_cf_clutter
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type full_t = kdb_cf_full_t,
    parameter type read_ctl_t = kdb_cf_read_ctl_t,
    parameter type rd_req_t = kdb_cf_rd_req_t,
    parameter type rd_rsp_t = kdb_cf_rd_rsp_t,
    parameter type coef_req_t = kdb_cf_coef_req_t,
    parameter type coef_rsp_t = kdb_cf_coef_rsp_t,
    parameter type page_evt_t = kdb_cf_page_evt_t,
    parameter type y_t = kdb_cf_y_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  full_t     full_i,
    output read_ctl_t read_ctl_o,
    output rd_req_t   rd_req_o,
    input  rd_rsp_t   rd_rsp_i,
    output coef_req_t coef_req_o,
    input  coef_rsp_t coef_rsp_i,
    output page_evt_t page_evt_o,
    input  logic      credit_return_i,
    output y_t        y_o,
    output logic      busy_o
);

  localparam int LANES = CFG.lanes;
  localparam int STAGES = 5;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic [ROUND_W-1:0] column;
    logic               page;
    kdb_cf_tag_t        tag;
  } beat_ctl_t;

  // Read the buffer
  logic                     active;
  beat_ctl_t                beat;

  kdb_cf_clutter_reader #(
      .CFG       (CFG),
      .full_t    (full_t),
      .read_ctl_t(read_ctl_t),
      .rd_req_t  (rd_req_t),
      .tag_t     (kdb_cf_tag_t)
  ) u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .full_i         (full_i),
      .read_ctl_o     (read_ctl_o),
      .rd_req_o       (rd_req_o),
      .credit_return_i(credit_return_i),
      .beat_valid_o   (beat.valid),
      .beat_first_o   (beat.first),
      .beat_last_o    (beat.last),
      .beat_round_o   (beat.column),
      .beat_page_o    (beat.page),
      .beat_tag_o     (beat.tag),
      .active_o       (active)
  );

  // Follow each beat from its request to the lanes
  // Stage 1 asks for the column, stage 2 receives it with the beat, stage 3
  // multiplies and stage 4 accumulates.
  beat_ctl_t [STAGES-1:1] ctl_q;
  logic      [STAGES-1:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:1], beat.valid};
    end
  end

  always_ff @(posedge clk) begin
    ctl_q <= {ctl_q[STAGES-2:1], beat};
  end

  // Use the reset valid bits in place of the copies in the stages
  beat_ctl_t [STAGES-1:1] stage;

  always_comb begin
    for (int index = 1; index < STAGES; index++) begin
      stage[index]       = ctl_q[index];
      stage[index].valid = valid_q[index];
    end
  end

  // Ask for the beat's column
  always_comb begin
    coef_req_o        = '0;
    coef_req_o.valid  = stage[1].valid;
    coef_req_o.page   = stage[1].page;
    coef_req_o.column = stage[1].column;
  end

  // Release the page with the ensemble's last column
  always_comb begin
    page_evt_o              = '0;
    page_evt_o.release_page = stage[2].valid && stage[2].last && stage[2].tag.ens_last;
    page_evt_o.page         = stage[2].page;
  end

  // Register the beat and its column
  logic signed [SAMPLE_W-1:0]             x_i_q;
  logic signed [SAMPLE_W-1:0]             x_q_q;
  logic        [   LANES-1:0][COEF_W-1:0] coef_q;

  always_ff @(posedge clk) begin
    if (stage[2].valid) begin
      x_i_q  <= rd_rsp_i.data[SAMPLE_W-1:0];
      x_q_q  <= rd_rsp_i.data[BEAT_W-1:SAMPLE_W];
      coef_q <= coef_rsp_i.column[LANES-1:0];
    end
  end

  // Filter in one lane per row
  logic signed [LANES-1:0][Y_W-1:0] lane_y_i;
  logic signed [LANES-1:0][Y_W-1:0] lane_y_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kdb_cf_clutter_lane u_lane (
        .clk        (clk),
        .mul_valid_i(stage[3].valid),
        .x_i_i      (x_i_q),
        .x_q_i      (x_q_q),
        .coef_i     (coef_q[lane]),
        .acc_valid_i(stage[4].valid),
        .acc_first_i(stage[4].first),
        .y_i_o      (lane_y_i[lane]),
        .y_q_o      (lane_y_q[lane])
    );
  end

  // Hold a gate's rows and send them one a cycle, row 0 first
  logic                             load;
  logic        [          N_W-1:0] rows_left_q;
  logic                             row_first_q;
  kdb_cf_tag_t                      hold_tag_q;
  logic signed [LANES-1:0][Y_W-1:0] hold_i_q;
  logic signed [LANES-1:0][Y_W-1:0] hold_q_q;

  assign load = stage[4].valid && stage[4].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_left_q <= '0;
      row_first_q <= 1'b0;
    end else if (load) begin
      rows_left_q <= stage[4].tag.rows;
      row_first_q <= 1'b1;
    end else if (rows_left_q != '0) begin
      rows_left_q <= rows_left_q - 1'b1;
      row_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      hold_i_q   <= lane_y_i;
      hold_q_q   <= lane_y_q;
      hold_tag_q <= stage[4].tag;
    end else begin
      for (int lane = 0; lane < LANES - 1; lane++) begin
        hold_i_q[lane] <= hold_i_q[lane+1];
        hold_q_q[lane] <= hold_q_q[lane+1];
      end
    end
  end

  always_comb begin
    y_o           = '0;
    y_o.valid     = rows_left_q != '0;
    y_o.y_i       = hold_i_q[0];
    y_o.y_q       = hold_q_q[0];
    y_o.row_first = row_first_q;
    y_o.row_last  = rows_left_q == N_W'(1);
    y_o.tag       = hold_tag_q;
  end

  always_comb begin
    busy_o = active || rows_left_q != '0;
    for (int index = 1; index < STAGES; index++) begin
      busy_o = busy_o || valid_q[index];
    end
  end

`ifndef SYNTHESIS
  a_read_data_timed :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_rsp_i.valid == stage[2].valid)
  else $error("read data not %0d cycles after its request", MEM_READ_LATENCY);

  a_hold_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) load |-> rows_left_q <= N_W'(1))
  else $error("holding register loaded before its rows left");

  a_rows_fit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      load |-> stage[4].tag.rows != '0 && int'(stage[4].tag.rows) <= LANES)
  else $error("gate with no rows or more rows than lanes");

  // Count ensembles taken and not yet past their page release
  logic [1:0] pages_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pages_held_q <= '0;
    end else begin
      pages_held_q <= pages_held_q + read_ctl_o.take - page_evt_o.release_page;
    end
  end

  a_page_release_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      page_evt_o.release_page |-> pages_held_q != '0)
  else $error("page released twice for one ensemble");

  a_pages_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pages_held_q <= 2'd2)
  else $error("more than two ensembles between take and page release");
`endif

endmodule
