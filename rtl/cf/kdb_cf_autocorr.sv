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
  localparam int LIMB_W = 13;
  localparam int PRODUCT_W = 2 * Y_W;
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int LOW_W = 32;
  localparam int HIGH_W = PRODUCT_W - LOW_W;
  localparam int ACC_HALF_W = R_W / 2;
  localparam int GROUP_W = 8;
  localparam int GROUPS = ACC_HALF_W / GROUP_W;
  localparam int PARTS = 3;
  localparam int PART_R0 = 0;
  localparam int PART_RE = 1;
  localparam int PART_IM = 2;

  typedef logic signed [R_W-1:0] sum_t;
  typedef logic [ACC_HALF_W-1:0] acc_half_t;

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

  // Add the products of one row, the low half first
  // A 57-bit add in one stage was a ripple chain longer than the clock, so
  // the low half and its carry are registered with the high operands, and
  // the high half is added in the next stage.
  typedef struct packed {
    logic                     carry;
    logic [LOW_W-1:0]         low;
    logic signed [HIGH_W-1:0] a_high;
    logic signed [HIGH_W-1:0] b_high;
  } part_t;

  logic     part_valid_q;
  row_ctl_t part_ctl_q;
  part_t    part_r0_q;
  part_t    part_re_q;
  part_t    part_im_q;
  row_ctl_t product_ctl;

  assign product_ctl = row_ctl_q[MUL_STAGES-1];

  // Form a + b, or a - b as a + ~b + 1, with the low half and its carry
  function automatic part_t low_part(logic signed [PRODUCT_W-1:0] a, logic signed [PRODUCT_W-1:0] b,
                                     logic subtract);
    logic [PRODUCT_W-1:0] b_operand;
    part_t part;
    b_operand = subtract ? ~b : b;
    {part.carry, part.low} = {1'b0, a[LOW_W-1:0]} + {1'b0, b_operand[LOW_W-1:0]}
        + (LOW_W + 1)'(subtract);
    part.a_high = a[PRODUCT_W-1:LOW_W];
    part.b_high = b_operand[PRODUCT_W-1:LOW_W];
    return part;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= row_valid_q[MUL_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q[MUL_STAGES-1]) begin
      part_ctl_q <= product_ctl;
      part_r0_q  <= low_part(ii, qq, 1'b0);
      if (product_ctl.first) begin
        part_re_q <= '0;
        part_im_q <= '0;
      end else begin
        part_re_q <= low_part(i_prev_i, q_prev_q, 1'b0);
        part_im_q <= low_part(q_prev_i, i_prev_q, 1'b1);
      end
    end
  end

  // Add the high halves with the low carry
  logic                     term_valid_q;
  row_ctl_t                 term_ctl_q;
  logic signed [TERM_W-1:0] term_r0_q;
  logic signed [TERM_W-1:0] term_re_q;
  logic signed [TERM_W-1:0] term_im_q;

  function automatic logic signed [TERM_W-1:0] high_part(part_t part);
    logic [TERM_W-LOW_W-1:0] high;
    high = (TERM_W - LOW_W)'($signed(part.a_high)) + (TERM_W - LOW_W)'($signed(part.b_high)) +
        (TERM_W - LOW_W)'(part.carry);
    return {high, part.low};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= part_valid_q;
    end
  end

  // Copy the first-row flag for every group of accumulator bits
  // One flag register drove the zero select of all 96 low accumulator bits
  // ahead of their ripple carry and missed the clock, so each group of bits
  // has its own copy. The copies carry the keep attribute, because synthesis
  // would otherwise join them again.
  (* keep *) logic [PARTS-1:0][GROUPS-1:0] term_first_q;

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      term_first_q <= {(PARTS * GROUPS) {part_ctl_q.first}};
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      term_ctl_q <= part_ctl_q;
      term_r0_q  <= high_part(part_r0_q);
      term_re_q  <= high_part(part_re_q);
      term_im_q  <= high_part(part_im_q);
    end
  end

  // Sum the rows of a gate, the low half first
  // A 64-bit accumulate in one stage missed the clock, so the low half and
  // its carry are summed in one stage and the high half a stage later. The
  // low half of a gate's sum is held beside the high half, because the next
  // gate's first row can overwrite the running low half in that stage.
  logic                    high_valid_q;
  logic                    high_last_q;
  kdb_cf_tag_t             high_tag_q;
  sum_t        [PARTS-1:0] term_wide;
  acc_half_t   [PARTS-1:0] acc_low_q;
  acc_half_t   [PARTS-1:0] acc_low_base;
  logic        [PARTS-1:0] acc_carry_q;
  acc_half_t   [PARTS-1:0] term_high_q;

  assign term_wide = {R_W'(term_im_q), R_W'(term_re_q), R_W'(term_r0_q)};

  // Start each gate from zero
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int group = 0; group < GROUPS; group++) begin
        acc_low_base[part][group*GROUP_W+:GROUP_W] =
            term_first_q[part][group] ? '0 : acc_low_q[part][group*GROUP_W+:GROUP_W];
      end
    end
  end

  // Copy the first-row flag again for the high accumulators
  (* keep *) logic [PARTS-1:0][GROUPS-1:0] high_first_q;

  always_ff @(posedge clk) begin
    if (term_valid_q) begin
      high_first_q <= {(PARTS * GROUPS) {term_ctl_q.first}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_valid_q <= 1'b0;
    end else begin
      high_valid_q <= term_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q) begin
      high_last_q <= term_ctl_q.last;
      high_tag_q  <= term_ctl_q.tag;
      for (int part = 0; part < PARTS; part++) begin
        {acc_carry_q[part], acc_low_q[part]} <= {1'b0, acc_low_base[part]}
            + {1'b0, term_wide[part][ACC_HALF_W-1:0]};
        term_high_q[part] <= term_wide[part][R_W-1:ACC_HALF_W];
      end
    end
  end

  // Add the high halves with the low carry
  logic                    gate_valid_q;
  logic                    gate_start;
  kdb_cf_tag_t             gate_tag_q;
  acc_half_t   [PARTS-1:0] acc_high_q;
  acc_half_t   [PARTS-1:0] acc_high_base;
  acc_half_t   [PARTS-1:0] gate_low_q;
  sum_t        [PARTS-1:0] gate_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_valid_q <= 1'b0;
    end else begin
      gate_valid_q <= high_valid_q && high_last_q;
    end
  end

  // Copy the gate valid and line start for each part of the window's zero selects
  (* keep *)
  logic [PARTS-1:0] gate_take_q;
  (* keep *)
  logic [PARTS-1:0] gate_start_q;

  assign gate_start = high_valid_q && high_last_q && high_tag_q.line_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_take_q  <= '0;
      gate_start_q <= '0;
    end else begin
      gate_take_q  <= {PARTS{high_valid_q && high_last_q}};
      gate_start_q <= {PARTS{gate_start}};
    end
  end

  // Start each gate from zero
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int group = 0; group < GROUPS; group++) begin
        acc_high_base[part][group*GROUP_W+:GROUP_W] =
            high_first_q[part][group] ? '0 : acc_high_q[part][group*GROUP_W+:GROUP_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (high_valid_q) begin
      gate_tag_q <= high_tag_q;
      for (int part = 0; part < PARTS; part++) begin
        acc_high_q[part] <= acc_high_base[part] + term_high_q[part]
            + ACC_HALF_W'(acc_carry_q[part]);
        gate_low_q[part] <= acc_low_q[part];
      end
    end
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_gate_sum
    assign gate_sum[part] = {acc_high_q[part], gate_low_q[part]};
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
      .gate_take_i (gate_take_q),
      .gate_start_i(gate_start_q),
      .gate_r0_i   (gate_sum[PART_R0]),
      .gate_re_i   (gate_sum[PART_RE]),
      .gate_im_i   (gate_sum[PART_IM]),
      .gate_tag_i  (gate_tag_q),
      .corr_o      (corr_o),
      .busy_o      (window_busy)
  );

  assign busy_o = row_valid_q != '0 || part_valid_q || term_valid_q || high_valid_q
      || gate_valid_q || window_busy;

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
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      y_i.valid |-> y_i.row_first == (rows_seen_q == '0))
  else $error("row_first out of place");

  a_row_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      y_i.valid && y_i.row_last |-> rows_seen_q + 1'b1 == y_i.tag.rows)
  else $error("gate with other than M rows");

  a_rows_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      y_i.valid |-> y_i.tag.rows >= N_W'(2) && int'(y_i.tag.rows) <= ROUNDS_MAX)
  else $error("M outside 2 to %0d", ROUNDS_MAX);

  a_lanes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      y_i.valid |-> int'(y_i.tag.rows) <= CFG.lanes)
  else $error("more rows than filter lanes");
`endif

endmodule
