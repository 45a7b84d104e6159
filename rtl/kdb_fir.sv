// Compensating FIR, transposed form on shared multipliers

module kdb_fir
  import kdb_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  kdb_tab_req_t                                 tab_req_i,
    output kdb_tab_rsp_t                                 tab_rsp_o,
    input  logic                                         valid_i,
    input  logic                                         drop_i,
    input  logic                                         first_i,
    input  logic                                         last_i,
    input  logic                                         bank_i,
    input  logic signed  [2*MAX_BEAMS-1:0][FIR_IN_W-1:0] data_i,
    input  side_t                                        side_i,
    output logic                                         valid_o,
    output logic signed  [2*MAX_BEAMS-1:0][    IQ_W-1:0] data_o,
    output side_t                                        side_o,
    output logic                                         sat_o
);

  localparam int JOBS = 2 * MAX_BEAMS;
  localparam int GROUPS = 2;
  localparam int STEPS = 16;
  localparam int STEP_W = 4;
  localparam int TAP_IDX_W = 5;
  localparam int BANKS = 2;
  localparam int PROD_W = FIR_IN_W + FIR_COEF_W;
  localparam int ACC_W = PROD_W + 4;
  localparam int OUT_SHIFT = 16;
  localparam int OUT_STAGES = 6;
  localparam int LOW_W = ACC_W / 2;
  localparam logic [FIR_COEF_W-1:0] COEF_UNITY = FIR_COEF_W'(16384);
  localparam int UNITY_TAP = 15;
  localparam logic signed [IQ_W-1:0] OUT_MAX = {1'b0, {(IQ_W - 1) {1'b1}}};
  localparam logic signed [IQ_W-1:0] OUT_MIN = {1'b1, {(IQ_W - 1) {1'b0}}};
  localparam int SCALED_W = ACC_W - OUT_SHIFT;
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'(OUT_MAX);
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = SCALED_W'(OUT_MIN);

  // Coefficient banks
  logic [BANKS-1:0][FIR_TAPS-1:0][FIR_COEF_W-1:0] coef_q;
  logic tab_hit;
  logic tab_bank;
  logic [TAP_IDX_W-1:0] tab_tap;
  logic [APB_DW-1:0] tab_rdata_q;

  assign tab_hit  = tab_req_i.valid && (tab_req_i.table_sel == TAB_FIR);
  assign tab_bank = tab_req_i.index[TAP_IDX_W];
  assign tab_tap  = tab_req_i.index[TAP_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          coef_q[bank][tap] <= (tap == UNITY_TAP) ? COEF_UNITY : '0;
        end
      end
      tab_rdata_q <= '0;
    end else begin
      if (tab_hit && tab_req_i.write && tab_tap < TAP_IDX_W'(FIR_TAPS)) begin
        coef_q[tab_bank][tab_tap] <= tab_req_i.wdata[FIR_COEF_W-1:0];
      end
      if (tab_hit && !tab_req_i.write && tab_tap < TAP_IDX_W'(FIR_TAPS)) begin
        tab_rdata_q <= APB_DW'(coef_q[tab_bank][tab_tap]);
      end else begin
        tab_rdata_q <= '0;
      end
    end
  end

  assign tab_rsp_o.rdata = tab_rdata_q;

  // Pending instant, used only when one arrives during a pass
  logic pend_valid_q;
  logic pend_drop_q;
  logic pend_first_q;
  logic pend_last_q;
  logic pend_bank_q;
  logic signed [JOBS-1:0][FIR_IN_W-1:0] pend_data_q;
  side_t pend_side_q;

  // Instant in the engine
  logic busy_q;
  logic [STEP_W-1:0] step_q;
  logic short_q;
  logic cur_drop_q;
  logic cur_first_q;
  logic cur_bank_q;
  logic signed [JOBS-1:0][FIR_IN_W-1:0] cur_data_q;
  side_t cur_side_q;

  logic pass_end;
  logic engine_free;
  logic start;
  logic take_pending;
  logic park;

  // A line's last instant and a drop turn need only the output step, so their
  // pass is one step long. Such an instant can come one period after a full
  // pass began, waits in the pending slot and still ends before the next line
  // starts, which keeps every other instant at a fixed latency.
  assign pass_end     = busy_q && (short_q || step_q == STEP_W'(STEPS - 1));
  assign engine_free  = !busy_q || pass_end;
  assign take_pending = pend_valid_q && engine_free;
  assign start        = engine_free && (pend_valid_q || valid_i);
  assign park         = valid_i && (pend_valid_q || !engine_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_drop_q  <= 1'b0;
      pend_first_q <= 1'b0;
      pend_last_q  <= 1'b0;
      pend_bank_q  <= 1'b0;
      pend_side_q  <= '0;
      busy_q       <= 1'b0;
      step_q       <= '0;
      short_q      <= 1'b0;
      cur_drop_q   <= 1'b0;
      cur_first_q  <= 1'b0;
      cur_bank_q   <= 1'b0;
      cur_side_q   <= '0;
    end else begin
      if (park) begin
        pend_valid_q <= 1'b1;
        pend_drop_q  <= drop_i;
        pend_first_q <= first_i;
        pend_last_q  <= last_i;
        pend_bank_q  <= bank_i;
        pend_side_q  <= side_i;
      end else if (take_pending) begin
        pend_valid_q <= 1'b0;
      end

      if (start) begin
        busy_q      <= 1'b1;
        step_q      <= '0;
        short_q     <= pend_valid_q ? (pend_drop_q || pend_last_q) : (drop_i || last_i);
        cur_drop_q  <= pend_valid_q ? pend_drop_q : drop_i;
        cur_first_q <= pend_valid_q ? pend_first_q : first_i;
        cur_bank_q  <= pend_valid_q ? pend_bank_q : bank_i;
        cur_side_q  <= pend_valid_q ? pend_side_q : side_i;
      end else if (pass_end) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      pend_data_q <= data_i;
    end
    if (start) begin
      cur_data_q <= pend_valid_q ? pend_data_q : data_i;
    end
  end

  // Partial sums of the transposed form, s[k] for k = 1 to 30
  logic signed [ACC_W-1:0] partial_q[JOBS][1:FIR_TAPS-1];

  // Issue: group g takes tap 2*step + g, tap 0 gives the output
  logic [GROUPS-1:0] op_valid_q;
  logic [TAP_IDX_W-1:0] op_tap_q[GROUPS];
  logic signed [FIR_COEF_W-1:0] op_coef_q[GROUPS];
  logic signed [ACC_W-1:0] op_acc_q[GROUPS][JOBS];
  logic signed [FIR_IN_W-1:0] op_data_q[JOBS];

  logic [TAP_IDX_W-1:0] issue_tap[GROUPS];
  logic [GROUPS-1:0] issue;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      issue_tap[g] = {step_q, 1'b0} + TAP_IDX_W'(g);
      issue[g] = busy_q && !cur_drop_q && issue_tap[g] < TAP_IDX_W'(FIR_TAPS)
          && (!short_q || issue_tap[g] == 0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= '0;
    end else begin
      op_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      op_tap_q[g] <= issue_tap[g];
      if (issue_tap[g] < TAP_IDX_W'(FIR_TAPS)) begin
        op_coef_q[g] <= $signed(coef_q[cur_bank_q][issue_tap[g]]);
      end else begin
        op_coef_q[g] <= '0;
      end
      for (int job = 0; job < JOBS; job++) begin
        if (cur_first_q || issue_tap[g] >= TAP_IDX_W'(FIR_TAPS - 1)) begin
          op_acc_q[g][job] <= '0;
        end else begin
          op_acc_q[g][job] <= partial_q[job][issue_tap[g]+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int job = 0; job < JOBS; job++) begin
      op_data_q[job] <= $signed(cur_data_q[job]);
    end
  end

  // Multiply
  logic [GROUPS-1:0] mul_valid_q;
  logic [TAP_IDX_W-1:0] mul_tap_q[GROUPS];
  logic signed [PROD_W-1:0] mul_prod_q[GROUPS][JOBS];
  logic signed [ACC_W-1:0] mul_acc_q[GROUPS][JOBS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= '0;
    end else begin
      mul_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    mul_tap_q <= op_tap_q;
    mul_acc_q <= op_acc_q;
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        mul_prod_q[g][job] <= op_data_q[job] * op_coef_q[g];
      end
    end
  end

  // Accumulate into the partial sums or the output, the low bits first and
  // the high part with their carry a cycle later. A pass reads tap k + 1
  // before it writes it, and the next pass that reads it starts 16 cycles or
  // more later.
  logic [LOW_W:0] sum_lo[GROUPS][JOBS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        sum_lo[g][job] = {1'b0, mul_prod_q[g][job][LOW_W-1:0]} + {1'b0, mul_acc_q[g][job][LOW_W-1:0]};
      end
    end
  end

  logic [GROUPS-1:0] wr_valid_q;
  logic out_take_q;
  logic [TAP_IDX_W-1:0] wr_tap_q[GROUPS];
  logic [LOW_W-1:0] wr_lo_q[GROUPS][JOBS];
  logic [GROUPS-1:0][JOBS-1:0] wr_carry_q;
  logic signed [PROD_W-LOW_W-1:0] wr_prod_hi_q[GROUPS][JOBS];
  logic signed [ACC_W-LOW_W-1:0] wr_acc_hi_q[GROUPS][JOBS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= '0;
      out_take_q <= 1'b0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        wr_valid_q[g] <= mul_valid_q[g] && mul_tap_q[g] != 0;
      end
      out_take_q <= mul_valid_q[0] && mul_tap_q[0] == 0;
    end
  end

  always_ff @(posedge clk) begin
    wr_tap_q <= mul_tap_q;
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        wr_lo_q[g][job]      <= sum_lo[g][job][LOW_W-1:0];
        wr_carry_q[g][job]   <= sum_lo[g][job][LOW_W];
        wr_prod_hi_q[g][job] <= mul_prod_q[g][job][PROD_W-1:LOW_W];
        wr_acc_hi_q[g][job]  <= mul_acc_q[g][job][ACC_W-1:LOW_W];
      end
    end
  end

  logic signed [ACC_W-1:0] sum[GROUPS][JOBS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        sum[g][job][ACC_W-1:LOW_W] = wr_acc_hi_q[g][job] + (ACC_W - LOW_W)'(wr_prod_hi_q[g][job])
            + (ACC_W - LOW_W)'({1'b0, wr_carry_q[g][job]});
        sum[g][job][LOW_W-1:0] = wr_lo_q[g][job];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (wr_valid_q[g]) begin
        for (int job = 0; job < JOBS; job++) begin
          partial_q[job][wr_tap_q[g]] <= sum[g][job];
        end
      end
    end
  end

  // Output pipeline, started by step 0 of every pass
  logic [OUT_STAGES:1] out_valid_q;
  side_t [OUT_STAGES:1] out_side_q;
  logic out_issue;

  assign out_issue = busy_q && step_q == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_side_q  <= '0;
    end else begin
      out_valid_q <= {out_valid_q[OUT_STAGES-1:1], out_issue};
      out_side_q  <= {out_side_q[OUT_STAGES-1:1], cur_side_q};
    end
  end

  logic signed [ACC_W-1:0] out_sum_q[JOBS];
  logic signed [ACC_W-1:0] out_round_q[JOBS];
  logic signed [SCALED_W-1:0] out_scaled[JOBS];
  logic signed [IQ_W-1:0] out_q[JOBS];
  logic [JOBS-1:0] out_sat;

  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      out_scaled[job] = out_round_q[job][ACC_W-1:OUT_SHIFT];
      out_sat[job] = (out_scaled[job] > SCALED_MAX) || (out_scaled[job] < SCALED_MIN);
      data_o[job] = out_q[job];
    end
  end

  always_ff @(posedge clk) begin
    for (int job = 0; job < JOBS; job++) begin
      out_sum_q[job]   <= out_take_q ? sum[0][job] : '0;
      out_round_q[job] <= out_sum_q[job] + (ACC_W'(1) <<< (OUT_SHIFT - 1));
      if (out_scaled[job] > SCALED_MAX) begin
        out_q[job] <= OUT_MAX;
      end else if (out_scaled[job] < SCALED_MIN) begin
        out_q[job] <= OUT_MIN;
      end else begin
        out_q[job] <= out_scaled[job][IQ_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_o <= 1'b0;
    end else begin
      sat_o <= out_valid_q[OUT_STAGES-1] && (|out_sat);
    end
  end

  assign valid_o = out_valid_q[OUT_STAGES];
  assign side_o  = out_side_q[OUT_STAGES];

`ifndef SYNTHESIS
  a_pending_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> !pend_valid_q || take_pending)
  else $error("FIR instant arrived with the pending slot full");

  // Only a short pass may wait, which keeps the latency of regular instants fixed
  a_regular_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> drop_i || last_i)
  else $error("FIR regular instant had to wait for the engine");

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && short_q |-> step_q == 0)
  else $error("FIR short pass ran past its first step");
`endif

endmodule
