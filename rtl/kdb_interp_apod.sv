// Interpolation and apodization

module kdb_interp_apod
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter type req_t = kdb_tap_rsp_t,
    parameter type rsp_t = kdb_term_t,
    localparam int LANES = CFG.channels * CFG.beams / SLOTS
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  kdb_line_t    [CFG.line_entries-1:0] line_tab_i,
    input  kdb_tab_req_t                        tab_req_i,
    output kdb_tab_rsp_t                        tab_rsp_o,
    input  kdb_slot_t                           slot_i,
    input  req_t                                req_i     [LANES],
    output kdb_slot_t                           slot_o,
    output rsp_t                                rsp_o     [LANES],
    output kdb_evt_t                            evt_o
);

  import kdb_lagrange_rom::LAGRANGE_COEF;

  localparam int WIN_BANKS = 2;
  localparam int PROD_W = COEF_W + SAMPLE_W;
  localparam int DIGIT_W = 4;
  localparam int SAMPLE_DIGITS = (SAMPLE_W + DIGIT_W - 1) / DIGIT_W;
  localparam int SAMPLE_TOP_W = SAMPLE_W - DIGIT_W * (SAMPLE_DIGITS - 1);
  localparam int PART_W = COEF_W + DIGIT_W + 1;
  localparam int PAIR_W = PROD_W + 1;
  localparam int ACC_W = PROD_W + 2;
  localparam int INTERP_FRAC = 13;
  localparam int ROUNDED_W = ACC_W - INTERP_FRAC;
  localparam int WEIGHTED_W = INTERP_W + WIN_W + 1;
  localparam int WEIGHT_DIGITS = WIN_W / DIGIT_W;
  localparam int WEIGHT_PART_W = INTERP_W + DIGIT_W + 1;
  localparam int APOD_FRAC = 7;
  localparam int MAIN_ROUNDED_W = WEIGHTED_W - APOD_FRAC;
  localparam int PIPE = 6;
  localparam int COEF_ENTRIES = PHASES * TAPS;
  localparam int WIN_TABLE_ENTRIES = WIN_BANKS * WIN_ENTRIES;

  localparam logic signed [ROUNDED_W-1:0] INTERP_MAX = ROUNDED_W'((1 << (INTERP_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] INTERP_MIN = -ROUNDED_W'(1 << (INTERP_W - 1));
  localparam logic signed [MAIN_ROUNDED_W-1:0] MAIN_MAX = MAIN_ROUNDED_W'((1 << (TERM_W - 1)) - 1);
  localparam logic signed [MAIN_ROUNDED_W-1:0] MAIN_MIN = -MAIN_ROUNDED_W'(1 << (TERM_W - 1));

  // Tables
  logic signed [COEF_W-1:0] coef     [   PHASES][       TAPS];
  logic        [ WIN_W-1:0] win      [WIN_BANKS][WIN_ENTRIES];
  logic                     coef_hit;
  logic                     win_hit;

  assign coef_hit = tab_req_i.valid && (tab_req_i.table_sel == TAB_COEF)
      && (tab_req_i.index < 10'(COEF_ENTRIES));
  assign win_hit = tab_req_i.valid && (tab_req_i.table_sel == TAB_WIN)
      && (tab_req_i.index < 10'(WIN_TABLE_ENTRIES));

  // Write the tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          coef[phase][tap] <= LAGRANGE_COEF[phase][tap];
        end
      end
    end else if (coef_hit && tab_req_i.write) begin
      coef[tab_req_i.index[5:2]][tab_req_i.index[1:0]] <= tab_req_i.wdata[COEF_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < WIN_BANKS; bank++) begin
        for (int entry = 0; entry < WIN_ENTRIES; entry++) begin
          win[bank][entry] <= WIN_W'(WEIGHT_ONE);
        end
      end
    end else if (win_hit && tab_req_i.write) begin
      win[tab_req_i.index[7]][tab_req_i.index[6:0]] <= tab_req_i.wdata[WIN_W-1:0];
    end
  end

  // Read the tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_rsp_o <= '0;
    end else begin
      tab_rsp_o <= '0;
      if (coef_hit && !tab_req_i.write) begin
        tab_rsp_o.rdata <= APB_DW'($unsigned(coef[tab_req_i.index[5:2]][tab_req_i.index[1:0]]));
      end else if (win_hit && !tab_req_i.write) begin
        tab_rsp_o.rdata <= APB_DW'(win[tab_req_i.index[7]][tab_req_i.index[6:0]]);
      end
    end
  end

  // Slot sideband
  kdb_slot_t slot_pipe[PIPE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PIPE; stage++) begin
        slot_pipe[stage] <= '0;
      end
    end else begin
      slot_pipe[0] <= slot_i;
      for (int stage = 1; stage < PIPE; stage++) begin
        slot_pipe[stage] <= slot_pipe[stage-1];
      end
    end
  end

  assign slot_o = slot_pipe[PIPE-1];

  // Window bank of the period's line
  logic win_bank;

  assign win_bank = line_tab_i[slot_i.tag.entry].win_bank;

  // Lanes
  logic [LANES-1:0] saturated;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Coefficient lookup
    logic                        valid_s1;
    logic                        active_s1;
    logic                        dax_b_s1;
    logic                        bank_s1;
    logic        [WIN_IDX_W-1:0] index_s1;
    logic signed [ SAMPLE_W-1:0] sample_s1 [TAPS];
    logic signed [   COEF_W-1:0] coef_s1   [TAPS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s1  <= 1'b0;
        active_s1 <= 1'b0;
        dax_b_s1  <= 1'b0;
        bank_s1   <= 1'b0;
        index_s1  <= '0;
        for (int tap = 0; tap < TAPS; tap++) begin
          sample_s1[tap] <= '0;
          coef_s1[tap]   <= '0;
        end
      end else begin
        valid_s1  <= req_i[lane].valid;
        active_s1 <= req_i[lane].valid && req_i[lane].active;
        dax_b_s1  <= req_i[lane].dax_b;
        bank_s1   <= win_bank;
        index_s1  <= req_i[lane].win_idx;
        for (int tap = 0; tap < TAPS; tap++) begin
          sample_s1[tap] <= req_i[lane].taps[tap];
          coef_s1[tap]   <= coef[req_i[lane].phase][tap];
        end
      end
    end

    // Tap products, one part per digit of the sample
    logic                        valid_s2;
    logic                        active_s2;
    logic                        dax_b_s2;
    logic                        bank_s2;
    logic        [WIN_IDX_W-1:0] index_s2;
    logic signed [   PART_W-1:0] part_s2   [TAPS][SAMPLE_DIGITS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2  <= 1'b0;
        active_s2 <= 1'b0;
        dax_b_s2  <= 1'b0;
        bank_s2   <= 1'b0;
        index_s2  <= '0;
        for (int tap = 0; tap < TAPS; tap++) begin
          for (int digit = 0; digit < SAMPLE_DIGITS; digit++) begin
            part_s2[tap][digit] <= '0;
          end
        end
      end else begin
        valid_s2  <= valid_s1;
        active_s2 <= active_s1;
        dax_b_s2  <= dax_b_s1;
        bank_s2   <= bank_s1;
        index_s2  <= index_s1;
        for (int tap = 0; tap < TAPS; tap++) begin
          for (int digit = 0; digit < SAMPLE_DIGITS - 1; digit++) begin
            part_s2[tap][digit] <= coef_s1[tap] *
                $signed({1'b0, sample_s1[tap][DIGIT_W*digit+:DIGIT_W]});
          end
          part_s2[tap][SAMPLE_DIGITS-1] <= coef_s1[tap] * $signed(
              sample_s1[tap][SAMPLE_W-1-:SAMPLE_TOP_W]
          );
        end
      end
    end

    // Pair sums, with the rounding half in the second pair
    logic signed [PAIR_W-1:0] product[TAPS];

    always_comb begin
      for (int tap = 0; tap < TAPS; tap++) begin
        product[tap] = '0;
        for (int digit = 0; digit < SAMPLE_DIGITS; digit++) begin
          product[tap] += PAIR_W'(part_s2[tap][digit]) <<< (DIGIT_W * digit);
        end
      end
    end

    logic                        valid_s3;
    logic                        active_s3;
    logic                        dax_b_s3;
    logic                        bank_s3;
    logic        [WIN_IDX_W-1:0] index_s3;
    logic signed [   PAIR_W-1:0] low_pair_s3;
    logic signed [   PAIR_W-1:0] high_pair_s3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s3     <= 1'b0;
        active_s3    <= 1'b0;
        dax_b_s3     <= 1'b0;
        bank_s3      <= 1'b0;
        index_s3     <= '0;
        low_pair_s3  <= '0;
        high_pair_s3 <= '0;
      end else begin
        valid_s3 <= valid_s2;
        active_s3 <= active_s2;
        dax_b_s3 <= dax_b_s2;
        bank_s3 <= bank_s2;
        index_s3 <= index_s2;
        low_pair_s3 <= product[0] + product[1];
        high_pair_s3 <= product[2] + product[3] + PAIR_W'(1 << (INTERP_FRAC - 1));
      end
    end

    // Filter output and window lookup
    logic signed [    ACC_W-1:0] sum;
    logic signed [ROUNDED_W-1:0] rounded;
    logic                        valid_s4;
    logic                        active_s4;
    logic                        dax_b_s4;
    logic                        clip_s4;
    logic signed [ INTERP_W-1:0] interp_s4;
    logic        [    WIN_W-1:0] weight_s4;

    assign sum = ACC_W'(low_pair_s3) + ACC_W'(high_pair_s3);
    assign rounded = ROUNDED_W'(sum >>> INTERP_FRAC);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s4  <= 1'b0;
        active_s4 <= 1'b0;
        dax_b_s4  <= 1'b0;
        clip_s4   <= 1'b0;
        interp_s4 <= '0;
        weight_s4 <= '0;
      end else begin
        valid_s4  <= valid_s3;
        active_s4 <= active_s3;
        dax_b_s4  <= dax_b_s3;
        clip_s4   <= (rounded > INTERP_MAX) || (rounded < INTERP_MIN);
        if (rounded > INTERP_MAX) begin
          interp_s4 <= INTERP_W'(INTERP_MAX);
        end else if (rounded < INTERP_MIN) begin
          interp_s4 <= INTERP_W'(INTERP_MIN);
        end else begin
          interp_s4 <= INTERP_W'(rounded);
        end
        weight_s4 <= win[bank_s3][index_s3];
      end
    end

    // Window product, one part per digit of the weight
    logic                            valid_s5;
    logic                            active_s5;
    logic                            dax_b_s5;
    logic                            clip_s5;
    logic signed [     INTERP_W-1:0] interp_s5;
    logic signed [WEIGHT_PART_W-1:0] weighted_s5[WEIGHT_DIGITS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s5  <= 1'b0;
        active_s5 <= 1'b0;
        dax_b_s5  <= 1'b0;
        clip_s5   <= 1'b0;
        interp_s5 <= '0;
        for (int digit = 0; digit < WEIGHT_DIGITS; digit++) begin
          weighted_s5[digit] <= '0;
        end
      end else begin
        valid_s5  <= valid_s4;
        active_s5 <= active_s4;
        dax_b_s5  <= dax_b_s4;
        clip_s5   <= clip_s4;
        interp_s5 <= interp_s4;
        for (int digit = 0; digit < WEIGHT_DIGITS; digit++) begin
          weighted_s5[digit] <= interp_s4 * $signed({1'b0, weight_s4[DIGIT_W*digit+:DIGIT_W]});
        end
      end
    end

    // Main term and routing
    logic signed [    WEIGHTED_W-1:0] weighted;
    logic signed [MAIN_ROUNDED_W-1:0] main_rounded;
    logic                             main_clip;
    logic signed [        TERM_W-1:0] main_term;
    rsp_t                             term;

    always_comb begin
      weighted = '0;
      for (int digit = 0; digit < WEIGHT_DIGITS; digit++) begin
        weighted += WEIGHTED_W'(weighted_s5[digit]) <<< (DIGIT_W * digit);
      end
    end

    assign main_rounded = MAIN_ROUNDED_W'((weighted + WEIGHTED_W'(1 << (APOD_FRAC - 1)))
        >>> APOD_FRAC);
    assign main_clip = (main_rounded > MAIN_MAX) || (main_rounded < MAIN_MIN);

    always_comb begin
      if (main_rounded > MAIN_MAX) begin
        main_term = TERM_W'(MAIN_MAX);
      end else if (main_rounded < MAIN_MIN) begin
        main_term = TERM_W'(MAIN_MIN);
      end else begin
        main_term = TERM_W'(main_rounded);
      end
    end

    always_comb begin
      term       = '0;
      term.valid = valid_s5;
      if (active_s5) begin
        term.main = main_term;
        if (dax_b_s5) begin
          term.dax_b = interp_s5;
        end else begin
          term.dax_a = interp_s5;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_o[lane]     <= '0;
        saturated[lane] <= 1'b0;
      end else begin
        rsp_o[lane]     <= term;
        saturated[lane] <= active_s5 && (clip_s5 || main_clip);
      end
    end
  end

  // Saturation event, one cycle after the terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o                     <= '0;
      evt_o.flag[FLAG_SATURATE] <= |saturated;
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_req_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) req_i[lane].valid |-> slot_i.valid)
    else $error("request on lane %0d outside a slot", lane);

    a_term_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_o[lane].valid |-> slot_o.valid)
    else $error("term on lane %0d outside a slot", lane);

    a_inactive_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !g_lane[lane].active_s5 |=> (rsp_o[lane].main == '0) && (rsp_o[lane].dax_a == '0)
        && (rsp_o[lane].dax_b == '0))
    else $error("inactive context on lane %0d gives a nonzero term", lane);
  end

  a_table_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(coef_hit && win_hit))
  else $error("table request decoded twice");
`endif

endmodule
