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
  localparam int TAP_SLOTS = 2 ** TAP_IDX_W;
  localparam int BANKS = 2;
  localparam int DATA_LIMB_W = FIR_IN_W / 2;
  localparam int COEF_LIMB_W = FIR_COEF_W / 2;
  localparam int LIMB_PROD_W = DATA_LIMB_W + COEF_LIMB_W;
  localparam int LIMB_PRODUCTS = 4;
  localparam int HH = 0;
  localparam int HL = 1;
  localparam int LH = 2;
  localparam int LL = 3;
  localparam int PROD_W = FIR_IN_W + FIR_COEF_W;
  localparam int ACC_W = PROD_W + 4;
  localparam int LOW_W = ACC_W / 2;
  localparam int OUT_SHIFT = 16;
  localparam int MAC_STAGES = 5;
  localparam int OUT_STAGES = 7;
  localparam logic [FIR_COEF_W-1:0] COEF_UNITY = FIR_COEF_W'(16384);
  localparam int UNITY_TAP = 15;
  localparam logic signed [ACC_W-1:0] OUT_HALF = ACC_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [IQ_W-1:0] OUT_MAX = {1'b0, {(IQ_W - 1) {1'b1}}};
  localparam logic signed [IQ_W-1:0] OUT_MIN = {1'b1, {(IQ_W - 1) {1'b0}}};
  localparam int SCALED_W = ACC_W - OUT_SHIFT;
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'(OUT_MAX);
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = SCALED_W'(OUT_MIN);

  // Coefficient banks
  logic [BANKS-1:0][FIR_TAPS-1:0][FIR_COEF_W-1:0] coef_q;
  logic [BANKS-1:0][TAP_SLOTS-1:0][FIR_COEF_W-1:0] coef;
  logic tab_hit;
  logic tab_bank;
  logic [TAP_IDX_W-1:0] tab_tap;
  logic [APB_DW-1:0] tab_rdata_q;

  assign tab_hit  = tab_req_i.valid && (tab_req_i.table_sel == TAB_FIR);
  assign tab_bank = tab_req_i.index[TAP_IDX_W];
  assign tab_tap  = tab_req_i.index[TAP_IDX_W-1:0];

  // Widen each bank to every 5-bit index, the slot past the last tap reads zero
  always_comb begin
    coef = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        coef[bank][tap] = coef_q[bank][tap];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          coef_q[bank][tap] <= (tap == UNITY_TAP) ? COEF_UNITY : '0;
        end
      end
      tab_rdata_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          if (tab_hit && tab_req_i.write && tab_bank == 1'(bank) && tab_tap == TAP_IDX_W'(tap)) begin
            coef_q[bank][tap] <= tab_req_i.wdata[FIR_COEF_W-1:0];
          end
        end
      end
      tab_rdata_q <= (tab_hit && !tab_req_i.write) ? APB_DW'(coef[tab_bank][tab_tap]) : '0;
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

  // Issue: group g takes tap 2*step + g, tap 0 gives the output
  logic [GROUPS-1:0] issue;
  logic out_issue;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      issue[g] = busy_q && !cur_drop_q && {step_q, 1'(g)} < TAP_IDX_W'(FIR_TAPS)
          && (!short_q || {step_q, 1'(g)} == '0);
    end
  end

  assign out_issue = busy_q && step_q == 0;

  // Step, valid and first flag beside the multiply-accumulate stages
  logic [MAC_STAGES:1][GROUPS-1:0] mac_valid_q;
  logic [MAC_STAGES:1][STEP_W-1:0] mac_step_q;
  logic op_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_q <= '0;
    end else begin
      mac_valid_q <= {mac_valid_q[MAC_STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    mac_step_q <= {mac_step_q[MAC_STAGES-1:1], step_q};
    op_first_q <= cur_first_q;
  end

  // Operands, one register pair for each limb product
  // Keep every copy, or synthesis joins the equal registers and the sample
  // line and coefficient fan out to all multipliers again.
  (* keep *) logic [DATA_LIMB_W-1:0] op_data_q[GROUPS][JOBS][LIMB_PRODUCTS];
  (* keep *) logic [COEF_LIMB_W-1:0] op_coef_q[GROUPS][JOBS][LIMB_PRODUCTS];

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        for (int limb = 0; limb < LIMB_PRODUCTS; limb++) begin
          if (limb == HH || limb == HL) begin
            op_data_q[g][job][limb] <= cur_data_q[job][FIR_IN_W-1:DATA_LIMB_W];
          end else begin
            op_data_q[g][job][limb] <= cur_data_q[job][DATA_LIMB_W-1:0];
          end
          if (limb == HH || limb == LH) begin
            op_coef_q[g][job][limb] <= coef[cur_bank_q][{step_q, 1'(g)}][FIR_COEF_W-1:COEF_LIMB_W];
          end else begin
            op_coef_q[g][job][limb] <= coef[cur_bank_q][{step_q, 1'(g)}][COEF_LIMB_W-1:0];
          end
        end
      end
    end
  end

  // Partial sums of the transposed form, s[k] for k = 1 to 30
  logic signed [ACC_W-1:0] partial_q[JOBS][1:FIR_TAPS-1];
  logic signed [ACC_W-1:0] partial[JOBS][TAP_SLOTS];

  // Widen to every 5-bit index, s[0] and s[31] read zero
  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      partial[job][0] = '0;
      partial[job][TAP_SLOTS-1] = '0;
      for (int tap = 1; tap < FIR_TAPS; tap++) begin
        partial[job][tap] = partial_q[job][tap];
      end
    end
  end

  // Limb products, and the partial sum s[k + 1] that tap k adds to
  // The sample splits into a signed high and an unsigned low half of 9 bits,
  // the coefficient into halves of 8 bits, so each product is 9 by 8 bits.
  logic signed [LIMB_PROD_W-1:0] prod_hh_q[GROUPS][JOBS];
  logic signed [LIMB_PROD_W-1:0] prod_hl_q[GROUPS][JOBS];
  logic signed [LIMB_PROD_W-1:0] prod_lh_q[GROUPS][JOBS];
  logic [LIMB_PROD_W-1:0] prod_ll_q[GROUPS][JOBS];
  logic signed [ACC_W-1:0] acc_q[GROUPS][JOBS];

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        prod_hh_q[g][job] <= LIMB_PROD_W'($signed(op_data_q[g][job][HH]) * $signed(op_coef_q[g][job][HH]));
        prod_hl_q[g][job] <= LIMB_PROD_W'($signed(op_data_q[g][job][HL])
            * $signed({1'b0, op_coef_q[g][job][HL]}));
        prod_lh_q[g][job] <= LIMB_PROD_W'($signed({1'b0, op_data_q[g][job][LH]})
            * $signed(op_coef_q[g][job][LH]));
        prod_ll_q[g][job] <= LIMB_PROD_W'(op_data_q[g][job][LL] * op_coef_q[g][job][LL]);
        if (op_first_q) begin
          acc_q[g][job] <= '0;
        end else begin
          acc_q[g][job] <= partial[job][{mac_step_q[1], 1'(g)}+1'b1];
        end
      end
    end
  end

  // Carry-save sum of the limb products and the partial sum
  // The high-high and low-low products do not overlap and are joined as
  // they are. The compression is written as gates so that the carry
  // propagates only in the two adder stages below.
  function automatic logic [1:0][ACC_W-1:0] carry_save(input logic [ACC_W-1:0] a,
                                                       input logic [ACC_W-1:0] b,
                                                       input logic [ACC_W-1:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  logic [1:0][ACC_W-1:0] csa_prod[GROUPS][JOBS];
  logic [ACC_W-1:0] csa_sum_q[GROUPS][JOBS];
  logic [ACC_W-1:0] csa_carry_q[GROUPS][JOBS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        csa_prod[g][job] = carry_save(ACC_W'($signed({prod_hh_q[g][job], prod_ll_q[g][job]})),
                                      ACC_W'(prod_hl_q[g][job]) <<< DATA_LIMB_W,
                                      ACC_W'(prod_lh_q[g][job]) <<< COEF_LIMB_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        {csa_carry_q[g][job], csa_sum_q[g][job]} <= carry_save(csa_prod[g][job][0], csa_prod[g][job][1],
                                                               acc_q[g][job]);
      end
    end
  end

  // Carry-propagate add, the low half first and the high half with its
  // carry a cycle later
  logic [LOW_W-1:0] add_low_q[GROUPS][JOBS];
  logic [GROUPS-1:0][JOBS-1:0] add_carry_q;
  logic [ACC_W-LOW_W-1:0] add_sum_high_q[GROUPS][JOBS];
  logic [ACC_W-LOW_W-1:0] add_carry_high_q[GROUPS][JOBS];
  logic signed [ACC_W-1:0] sum_q[GROUPS][JOBS];

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int job = 0; job < JOBS; job++) begin
        {add_carry_q[g][job], add_low_q[g][job]} <=
            {1'b0, csa_sum_q[g][job][LOW_W-1:0]} + {1'b0, csa_carry_q[g][job][LOW_W-1:0]};
        add_sum_high_q[g][job] <= csa_sum_q[g][job][ACC_W-1:LOW_W];
        add_carry_high_q[g][job] <= csa_carry_q[g][job][ACC_W-1:LOW_W];
        sum_q[g][job] <= {add_sum_high_q[g][job] + add_carry_high_q[g][job]
            + (ACC_W - LOW_W)'(add_carry_q[g][job]), add_low_q[g][job]};
      end
    end
  end

  // Write the partial sums
  // A pass reads s[k + 1] one cycle after it issues tap k and writes s[k]
  // six cycles after, so it reads every partial sum before it writes it,
  // and the next pass that reads it starts 16 cycles or more later.
  always_ff @(posedge clk) begin
    for (int tap = 1; tap < FIR_TAPS; tap++) begin
      if (mac_valid_q[MAC_STAGES][tap%GROUPS] && mac_step_q[MAC_STAGES] == STEP_W'(tap / GROUPS)) begin
        for (int job = 0; job < JOBS; job++) begin
          partial_q[job][tap] <= sum_q[tap%GROUPS][job];
        end
      end
    end
  end

  // Output pipeline, started by step 0 of every pass
  logic [OUT_STAGES:1] out_valid_q;
  side_t [OUT_STAGES:1] out_side_q;
  logic out_take;

  assign out_take = mac_valid_q[MAC_STAGES][0] && mac_step_q[MAC_STAGES] == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_side_q  <= '0;
    end else begin
      out_valid_q <= {out_valid_q[OUT_STAGES-1:1], out_issue};
      out_side_q  <= {out_side_q[OUT_STAGES-1:1], cur_side_q};
    end
  end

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

  // Round half up, then saturate
  always_ff @(posedge clk) begin
    for (int job = 0; job < JOBS; job++) begin
      out_round_q[job] <= (out_take ? sum_q[0][job] : '0) + OUT_HALF;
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
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) valid_i |-> !pend_valid_q || take_pending)
  else $error("FIR instant arrived with the pending slot full");

  // Only a short pass may wait, which keeps the latency of regular instants fixed
  a_regular_never_waits :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) park |-> drop_i || last_i)
  else $error("FIR regular instant had to wait for the engine");

  a_step_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) busy_q && short_q |-> step_q == 0)
  else $error("FIR short pass ran past its first step");
`endif

endmodule
