// Transmit fire delay calculator

module kdb_tx_delay_calc
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG,
    parameter type req_t = kdb_tx_calc_req_t,
    parameter type rsp_t = kdb_tx_calc_rsp_t,
    parameter type elem_req_t = kdb_tx_elem_req_t,
    parameter type elem_rsp_t = kdb_tx_elem_rsp_t,
    parameter type wr_t = kdb_tx_delay_wr_t,
    parameter type evt_t = kdb_tx_evt_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [POSITION_W-1:0] position,
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                       req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rsp_t                       rsp_o,
    output elem_req_t                  elem_req_o,
    input  elem_rsp_t                  elem_rsp_i,
    output wr_t                        delay_wr_o,
    output evt_t                       evt_o
);

  localparam int ELEMENTS = CFG.elements;
  localparam int WRITTEN_W = ELEM_W + 1;
  localparam int TREF16_W = TREF_W + TAU_FRAC - TREF_FRAC + 1;
  localparam int DOT_W = 2 * DIFF_W + 1;
  localparam int DOT_SUM_STAGES = 2;
  localparam int DOT_STAGES = DOT_SUM_STAGES + 3;
  localparam int RADICAND_W = SQUARE_SUM_W + 2 * ROOT_FRAC;
  localparam int PRODUCT_W = SCALE_W + ROOT_W;
  localparam int PATH_SHIFT = SCALE_FRAC + ROOT_FRAC - TAU_FRAC;
  localparam int PATH_W = PRODUCT_W - PATH_SHIFT;
  localparam int PLANE_SHIFT = SCALE_FRAC - TAU_FRAC;
  localparam int SCALE_STAGES = 5;
  localparam int LIMB_W = 15;
  localparam int ROOT_STAGE = DOT_STAGES + ROOT_W;
  localparam int PATH_STAGE = ROOT_STAGE + SCALE_STAGES;
  localparam int WHOLE_W = TAU_W - TAU_FRAC;

  typedef struct packed {
    logic              valid;
    logic [ELEM_W-1:0] index;
    logic              enable;
  } side_t;

  // Keep the descriptor fields of the request
  // t16 carries the half clock of the final rounding, so the delay is its
  // whole part after one subtraction or addition.
  logic                            plane_q;
  logic        [GLOBAL_ELEM_W-1:0] first_q;
  logic        [GLOBAL_ELEM_W-1:0] last_q;
  logic        [     TREF16_W-1:0] t16_q;
  logic        [      SCALE_W-1:0] scale_q;
  logic signed [       TERM_W-1:0] term_x_q;
  logic signed [       TERM_W-1:0] term_z_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plane_q  <= 1'b0;
      first_q  <= '0;
      last_q   <= '0;
      t16_q    <= '0;
      scale_q  <= '0;
      term_x_q <= '0;
      term_z_q <= '0;
    end else if (req_i.valid) begin
      plane_q <= req_i.desc.mode == MODE_PLANE;
      first_q <= req_i.desc.first_element;
      last_q <= req_i.desc.last_element;
      t16_q    <= {1'b0, req_i.desc.t_ref, (TAU_FRAC - TREF_FRAC)'(0)}
                + TREF16_W'(2 ** (TAU_FRAC - 1));
      scale_q <= req_i.desc.scale;
      term_x_q <= req_i.desc.term_x;
      term_z_q <= req_i.desc.term_z;
    end
  end

  // Read every element, one per cycle
  logic              issuing_q;
  logic [ELEM_W-1:0] issue_index_q;
  logic              expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q     <= 1'b0;
      issue_index_q <= '0;
      expect_q      <= 1'b0;
    end else begin
      if (req_i.valid) begin
        issuing_q     <= 1'b1;
        issue_index_q <= '0;
      end else if (issuing_q) begin
        issuing_q     <= int'(issue_index_q) != ELEMENTS - 1;
        issue_index_q <= issue_index_q + 1'b1;
      end
      expect_q <= issuing_q && !req_i.valid;
    end
  end

  always_comb begin
    elem_req_o       = '0;
    elem_req_o.valid = issuing_q;
    elem_req_o.index = issue_index_q;
  end

  // Drop the answer to a read of an abandoned request
  logic                     elem_take;
  logic [GLOBAL_ELEM_W-1:0] global_index;
  logic                     in_aperture;

  assign elem_take    = elem_rsp_i.valid && expect_q;
  assign global_index = GLOBAL_ELEM_W'(position * ELEMENTS + elem_rsp_i.index);
  assign in_aperture  = global_index >= first_q && global_index <= last_q;

  // Form the differences or the plane-wave terms
  logic signed [DIFF_W-1:0] element_x;
  logic signed [DIFF_W-1:0] element_z;
  logic signed [DIFF_W-1:0] diff_x;
  logic signed [DIFF_W-1:0] diff_z;
  logic signed [DIFF_W-1:0] factor_a  [2];
  logic signed [DIFF_W-1:0] factor_b  [2];

  assign element_x = DIFF_W'($signed(elem_rsp_i.entry.x));
  assign element_z = DIFF_W'($signed(elem_rsp_i.entry.z));
  assign diff_x    = DIFF_W'(term_x_q) - element_x;
  assign diff_z    = DIFF_W'(term_z_q) - element_z;

  always_comb begin
    if (plane_q) begin
      factor_a[0] = DIFF_W'(term_x_q);
      factor_b[0] = element_x;
      factor_a[1] = DIFF_W'(term_z_q);
      factor_b[1] = element_z;
    end else begin
      factor_a[0] = diff_x;
      factor_b[0] = diff_x;
      factor_a[1] = diff_z;
      factor_b[1] = diff_z;
    end
  end

  // Carry the element along the pipeline
  // A new request clears every stage, so nothing of the abandoned one is
  // written after it.
  side_t side_q[1:PATH_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= PATH_STAGE; stage++) begin
        side_q[stage] <= '0;
      end
    end else begin
      side_q[1].valid  <= elem_take && !req_i.valid;
      side_q[1].index  <= elem_rsp_i.index;
      side_q[1].enable <= in_aperture && !elem_rsp_i.entry.disable_element;
      for (int stage = 2; stage <= PATH_STAGE; stage++) begin
        side_q[stage]       <= side_q[stage-1];
        side_q[stage].valid <= side_q[stage-1].valid && !req_i.valid;
      end
    end
  end

  // Square sum, or the plane-wave sum with its rounding offset
  logic signed [DOT_W-1:0] dot;

  kdb_tx_dot_mul #(
      .IN_W       (DIFF_W),
      .LOW_W      (DIFF_W / 2),
      .ROUND_SHIFT(PLANE_SHIFT),
      .SUM_STAGES (DOT_SUM_STAGES)
  ) u_dot (
      .clk    (clk),
      .a_i    (factor_a),
      .b_i    (factor_b),
      .round_i(plane_q),
      .sum_o  (dot)
  );

  // Take the distance in quarter units
  logic [RADICAND_W-1:0] radicand;
  logic [    ROOT_W-1:0] root;

  assign radicand = {dot[SQUARE_SUM_W-1:0], (2 * ROOT_FRAC)'(0)};

  kdb_isqrt #(
      .IN_W(RADICAND_W)
  ) u_isqrt (
      .clk       (clk),
      .radicand_i(radicand),
      .root_o    (root)
  );

  // Scale the distance to clocks, rounded to the delay fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   PATH_W-1:0] path;

  kdb_split_mul #(
      .A_W        (SCALE_W),
      .B_W        (ROOT_W),
      .A_SIGNED   (1'b0),
      .B_SIGNED   (1'b0),
      .STAGES     (SCALE_STAGES),
      .LIMB_W     (LIMB_W),
      .ROUND_SHIFT(PATH_SHIFT)
  ) u_scale (
      .clk(clk),
      .a_i(scale_q),
      .b_i(root),
      .p_o(product)
  );

  assign path = product[PRODUCT_W-1:PATH_SHIFT];

  // Subtract the path, or add the plane-wave term
  // Keep the fraction of tau_q, although only its whole part is used, so
  // the error before rounding can be observed in simulation
  side_t                   tau_side_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TAU_W-1:0] tau_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_side_q <= '0;
      tau_q      <= '0;
    end else begin
      if (plane_q) begin
        tau_side_q <= side_q[DOT_STAGES];
        tau_q      <= $signed(TAU_W'(t16_q)) + TAU_W'(dot >>> PLANE_SHIFT);
      end else begin
        tau_side_q <= side_q[PATH_STAGE];
        tau_q      <= $signed(TAU_W'(t16_q)) - $signed(TAU_W'(path));
      end
      if (req_i.valid) begin
        tau_side_q.valid <= 1'b0;
      end
    end
  end

  // Round to whole clocks and saturate
  logic signed [WHOLE_W-1:0] whole;
  logic                      below;
  logic                      above;
  logic                      saturated_q;

  assign whole = tau_q[TAU_W-1:TAU_FRAC];
  assign below = whole < 0;
  assign above = whole > WHOLE_W'(DELAY_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_wr_o  <= '0;
      saturated_q <= 1'b0;
    end else begin
      delay_wr_o        <= '0;
      delay_wr_o.valid  <= tau_side_q.valid && !req_i.valid;
      delay_wr_o.index  <= tau_side_q.index;
      delay_wr_o.enable <= tau_side_q.enable;
      if (!tau_side_q.enable || below) begin
        delay_wr_o.delay <= '0;
      end else if (above) begin
        delay_wr_o.delay <= DELAY_W'(DELAY_MAX);
      end else begin
        delay_wr_o.delay <= whole[DELAY_W-1:0];
      end
      saturated_q <= tau_side_q.valid && tau_side_q.enable && (below || above) && !req_i.valid;
    end
  end

  always_comb begin
    evt_o                     = '0;
    evt_o.saturated           = saturated_q;
    evt_o.flag[FLAG_SATURATE] = saturated_q;
  end

  // Keep the largest delay and finish after the last write
  logic [WRITTEN_W-1:0] written_q;
  logic                 done_q;
  logic                 any_enabled_q;
  logic [  DELAY_W-1:0] largest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q     <= '0;
      done_q        <= 1'b0;
      any_enabled_q <= 1'b0;
      largest_q     <= '0;
    end else if (req_i.valid) begin
      written_q     <= '0;
      done_q        <= 1'b0;
      any_enabled_q <= 1'b0;
      largest_q     <= '0;
    end else begin
      done_q <= delay_wr_o.valid && int'(written_q) == ELEMENTS - 1;
      if (delay_wr_o.valid) begin
        written_q <= written_q + 1'b1;
      end
      if (delay_wr_o.valid && delay_wr_o.enable) begin
        any_enabled_q <= 1'b1;
        if (delay_wr_o.delay > largest_q) begin
          largest_q <= delay_wr_o.delay;
        end
      end
    end
  end

  always_comb begin
    rsp_o             = '0;
    rsp_o.done        = done_q;
    rsp_o.any_enabled = any_enabled_q;
    rsp_o.largest     = largest_q;
  end

`ifndef SYNTHESIS
  // Assertions use the reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (ELEMENTS <= 2 ** ELEM_W && ELEMENTS * CFG.instances <= 2 ** GLOBAL_ELEM_W)
    else $error("kdb_tx_delay_calc element index too narrow for the configuration");
    assert (PATH_STAGE + ELEMENTS + 4 <= CALC_LIMIT - 2)
    else $error("kdb_tx_delay_calc pipeline too deep for the cycle budget");
    assert (TAU_FRAC >= TREF_FRAC && PATH_W + 2 <= TAU_W && TREF16_W < TAU_W)
    else $error("kdb_tx_delay_calc formats do not fit the delay width");
  end

  // Count the cycles and the writes of the current request
  int unsigned                since_request;
  logic                       in_progress;
  logic        [ELEMENTS-1:0] written_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_request <= 0;
      in_progress   <= 1'b0;
      written_mask  <= '0;
    end else if (req_i.valid) begin
      since_request <= 1;
      in_progress   <= 1'b1;
      written_mask  <= '0;
    end else begin
      if (in_progress) begin
        since_request <= since_request + 1;
      end
      if (rsp_o.done) begin
        in_progress <= 1'b0;
      end
      if (delay_wr_o.valid) begin
        written_mask[delay_wr_o.index] <= 1'b1;
      end
    end
  end

  a_elem_read_in_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      elem_rsp_i.valid && expect_q |-> elem_rsp_i.index == $past(
      issue_index_q
  ))
  else $error("element answer with another index than the one read");

  a_one_element_in :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) elem_take |-> $past(
      elem_req_o.valid
  ) && !$past(
      req_i.valid
  ))
  else $error("element taken without its read");

  a_write_in_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) delay_wr_o.valid |-> in_progress)
  else $error("delay written outside a request");

  a_write_index :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      delay_wr_o.valid |-> int'(delay_wr_o.index) < ELEMENTS)
  else $error("delay written outside the element range");

  a_write_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      delay_wr_o.valid |-> !written_mask[delay_wr_o.index])
  else $error("element delay written twice in one request");

  a_disabled_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      delay_wr_o.valid && !delay_wr_o.enable |-> delay_wr_o.delay == '0)
  else $error("delay of an element that is not driven is not zero");

  a_done_all_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rsp_o.done |-> &written_mask)
  else $error("done before every element was written");

  a_done_budget :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      in_progress |-> since_request <= CALC_LIMIT - 2)
  else $error("delay calculation over its cycle budget");

  a_saturated_enabled :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      saturated_q |-> delay_wr_o.valid && delay_wr_o.enable)
  else $error("saturation event without a driven element");

  a_square_sum_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !plane_q && side_q[DOT_STAGES].valid |-> dot[DOT_W-1:SQUARE_SUM_W] == '0)
  else $error("square sum outside its width");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
