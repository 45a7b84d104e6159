// Color-flow autocorrelation

module kdb_cf_autocorr
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type y_t = kdb_cf_y_t,
    parameter type corr_t = kdb_cf_corr_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  y_t    y_i,
    output corr_t corr_o,
    output logic  busy_o
);

  localparam int MUL_STAGES = 5;
  localparam int LIMB_W = 15;
  localparam int PRODUCT_W = 2 * Y_W;
  localparam int TERM_W = PRODUCT_W + 1;

  typedef struct packed {
    logic        first;
    logic        last;
    kdb_cf_tag_t tag;
  } row_ctl_t;

  // Keep the previous row for the lag-one products
  logic signed [Y_W-1:0] prev_i_q;
  logic signed [Y_W-1:0] prev_q_q;

  always_ff @(posedge clk) begin
    if (y_i.valid) begin
      prev_i_q <= y_i.y_i;
      prev_q_q <= y_i.y_q;
    end
  end

  // Multiply on registered limbs
  logic signed [PRODUCT_W-1:0] ii;
  logic signed [PRODUCT_W-1:0] qq;
  logic signed [PRODUCT_W-1:0] i_prev_i;
  logic signed [PRODUCT_W-1:0] q_prev_q;
  logic signed [PRODUCT_W-1:0] q_prev_i;
  logic signed [PRODUCT_W-1:0] i_prev_q;

  kdb_split_mul #(
      .A_W   (Y_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES),
      .LIMB_W(LIMB_W)
  ) u_mul_ii (
      .clk(clk),
      .a_i(y_i.y_i),
      .b_i(y_i.y_i),
      .p_o(ii)
  );

  kdb_split_mul #(
      .A_W   (Y_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES),
      .LIMB_W(LIMB_W)
  ) u_mul_qq (
      .clk(clk),
      .a_i(y_i.y_q),
      .b_i(y_i.y_q),
      .p_o(qq)
  );

  kdb_split_mul #(
      .A_W   (Y_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES),
      .LIMB_W(LIMB_W)
  ) u_mul_i_prev_i (
      .clk(clk),
      .a_i(y_i.y_i),
      .b_i(prev_i_q),
      .p_o(i_prev_i)
  );

  kdb_split_mul #(
      .A_W   (Y_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES),
      .LIMB_W(LIMB_W)
  ) u_mul_q_prev_q (
      .clk(clk),
      .a_i(y_i.y_q),
      .b_i(prev_q_q),
      .p_o(q_prev_q)
  );

  kdb_split_mul #(
      .A_W   (Y_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES),
      .LIMB_W(LIMB_W)
  ) u_mul_q_prev_i (
      .clk(clk),
      .a_i(y_i.y_q),
      .b_i(prev_i_q),
      .p_o(q_prev_i)
  );

  kdb_split_mul #(
      .A_W   (Y_W),
      .B_W   (Y_W),
      .STAGES(MUL_STAGES),
      .LIMB_W(LIMB_W)
  ) u_mul_i_prev_q (
      .clk(clk),
      .a_i(y_i.y_i),
      .b_i(prev_q_q),
      .p_o(i_prev_q)
  );

  // Delay the row marks and tag with the products
  logic     [MUL_STAGES-1:0] row_valid_q;
  row_ctl_t [MUL_STAGES-1:0] row_ctl_q;
  row_ctl_t                  row_in;

  assign row_in = '{first: y_i.row_first, last: y_i.row_last, tag: y_i.tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= '0;
    end else begin
      row_valid_q <= {row_valid_q[MUL_STAGES-2:0], y_i.valid};
    end
  end

  always_ff @(posedge clk) begin
    row_ctl_q <= {row_ctl_q[MUL_STAGES-2:0], row_in};
  end

  // Add the products of one row
  logic                     term_valid_q;
  row_ctl_t                 term_ctl_q;
  logic signed [TERM_W-1:0] term_r0_q;
  logic signed [TERM_W-1:0] term_re_q;
  logic signed [TERM_W-1:0] term_im_q;
  row_ctl_t                 product_ctl;

  assign product_ctl = row_ctl_q[MUL_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= row_valid_q[MUL_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[MUL_STAGES-1]) begin
      term_ctl_q <= product_ctl;
      term_r0_q  <= TERM_W'(ii) + TERM_W'(qq);
      if (product_ctl.first) begin
        term_re_q <= '0;
        term_im_q <= '0;
      end else begin
        term_re_q <= TERM_W'(i_prev_i) + TERM_W'(q_prev_q);
        term_im_q <= TERM_W'(q_prev_i) - TERM_W'(i_prev_q);
      end
    end
  end

  // Sum the rows of a gate
  logic signed [R_W-1:0] acc_r0_q;
  logic signed [R_W-1:0] acc_re_q;
  logic signed [R_W-1:0] acc_im_q;
  logic signed [R_W-1:0] next_r0;
  logic signed [R_W-1:0] next_re;
  logic signed [R_W-1:0] next_im;
  logic                  gate_valid_q;
  kdb_cf_tag_t           gate_tag_q;

  assign next_r0 = (term_ctl_q.first ? '0 : acc_r0_q) + R_W'(term_r0_q);
  assign next_re = (term_ctl_q.first ? '0 : acc_re_q) + R_W'(term_re_q);
  assign next_im = (term_ctl_q.first ? '0 : acc_im_q) + R_W'(term_im_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_valid_q <= 1'b0;
    end else begin
      gate_valid_q <= term_valid_q && term_ctl_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q) begin
      acc_r0_q   <= next_r0;
      acc_re_q   <= next_re;
      acc_im_q   <= next_im;
      gate_tag_q <= term_ctl_q.tag;
    end
  end

  // Sum over the axial window
  logic window_busy;

  kdb_cf_autocorr_window #(
      .tag_t (kdb_cf_tag_t),
      .corr_t(corr_t)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_valid_i(gate_valid_q),
      .gate_r0_i   (acc_r0_q),
      .gate_re_i   (acc_re_q),
      .gate_im_i   (acc_im_q),
      .gate_tag_i  (gate_tag_q),
      .corr_o      (corr_o),
      .busy_o      (window_busy)
  );

  assign busy_o = row_valid_q != '0 || term_valid_q || gate_valid_q || window_busy;

  // Track the rows of the gate in flight
  logic [N_W-1:0] rows_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_seen_q <= '0;
    end else if (y_i.valid) begin
      rows_seen_q <= y_i.row_last ? '0 : rows_seen_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      y_i.valid |-> y_i.row_first == (rows_seen_q == '0))
  else $error("row_first out of place");

  a_row_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      y_i.valid && y_i.row_last |-> rows_seen_q + 1'b1 == y_i.tag.rows)
  else $error("gate with other than M rows");

  a_rows_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      y_i.valid |-> y_i.tag.rows >= N_W'(2) && int'(y_i.tag.rows) <= ROUNDS_MAX)
  else $error("M outside 2 to %0d", ROUNDS_MAX);

  a_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      y_i.valid |-> int'(y_i.tag.rows) <= CFG.lanes)
  else $error("more rows than filter lanes");
`endif

endmodule
