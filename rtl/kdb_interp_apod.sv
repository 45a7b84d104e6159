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
  localparam int DIGIT_W = 4;
  localparam int SAMPLE_DIGITS = (SAMPLE_W + DIGIT_W - 1) / DIGIT_W;
  localparam int SAMPLE_TOP_W = SAMPLE_W - DIGIT_W * (SAMPLE_DIGITS - 1);
  localparam int PART_W = COEF_W + DIGIT_W + 1;
  localparam int COLUMN_W = PART_W + 2;
  localparam int HALF_W = COLUMN_W + DIGIT_W + 1;
  localparam int ACC_W = COEF_W + SAMPLE_W + 2;
  localparam int INTERP_FRAC = 13;
  localparam int ROUNDED_W = ACC_W - INTERP_FRAC;
  localparam int WEIGHT_DIGITS = WIN_W / DIGIT_W;
  localparam int WEIGHT_PART_W = INTERP_W + DIGIT_W + 1;
  localparam int WEIGHT_HALF_W = WEIGHT_PART_W + DIGIT_W + 1;
  localparam int WEIGHTED_W = INTERP_W + WIN_W + 1;
  localparam int APOD_FRAC = 7;
  localparam int MAIN_ROUNDED_W = WEIGHTED_W - APOD_FRAC;
  localparam int PIPE = 10;
  localparam int COEF_ENTRIES = PHASES * TAPS;
  localparam int WIN_TABLE_ENTRIES = WIN_BANKS * WIN_ENTRIES;

  localparam logic signed [ROUNDED_W-1:0] INTERP_MAX = ROUNDED_W'((1 << (INTERP_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] INTERP_MIN = -ROUNDED_W'(1 << (INTERP_W - 1));
  localparam logic signed [MAIN_ROUNDED_W-1:0] MAIN_MAX = MAIN_ROUNDED_W'((1 << (TERM_W - 1)) - 1);
  localparam logic signed [MAIN_ROUNDED_W-1:0] MAIN_MIN = -MAIN_ROUNDED_W'(1 << (TERM_W - 1));
  localparam logic signed [PART_W-1:0] INTERP_HALF = PART_W'(1 << (INTERP_FRAC - 1));
  localparam logic signed [WEIGHT_PART_W-1:0] APOD_HALF = WEIGHT_PART_W'(1 << (APOD_FRAC - 1));

  typedef struct packed {
    logic valid;
    logic active;
    logic dax_b;
  } lane_side_t;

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
    lane_side_t side[1:PIPE-1];

    // Carry the lane sideband beside the data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 1; stage < PIPE; stage++) begin
          side[stage] <= '0;
        end
      end else begin
        side[1] <= '{
            valid: req_i[lane].valid,
            active: req_i[lane].valid && req_i[lane].active,
            dax_b: req_i[lane].dax_b
        };
        for (int stage = 2; stage < PIPE; stage++) begin
          side[stage] <= side[stage-1];
        end
      end
    end

    // Look up the coefficients
    logic signed [ SAMPLE_W-1:0] sample_s1[TAPS];
    logic signed [   COEF_W-1:0] coef_s1  [TAPS];
    logic                        bank_s1;
    logic        [WIN_IDX_W-1:0] index_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_s1  <= 1'b0;
        index_s1 <= '0;
        for (int tap = 0; tap < TAPS; tap++) begin
          sample_s1[tap] <= '0;
          coef_s1[tap]   <= '0;
        end
      end else begin
        bank_s1  <= win_bank;
        index_s1 <= req_i[lane].win_idx;
        for (int tap = 0; tap < TAPS; tap++) begin
          sample_s1[tap] <= req_i[lane].taps[tap];
          coef_s1[tap]   <= coef[req_i[lane].phase][tap];
        end
      end
    end

    // Multiply each tap by the digits of its sample, with the rounding half
    // of the filter in the lowest digit of the last tap
    logic signed [   PART_W-1:0] part_s2  [SAMPLE_DIGITS][TAPS];
    logic                        bank_s2;
    logic        [WIN_IDX_W-1:0] index_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_s2  <= 1'b0;
        index_s2 <= '0;
        for (int digit = 0; digit < SAMPLE_DIGITS; digit++) begin
          for (int tap = 0; tap < TAPS; tap++) begin
            part_s2[digit][tap] <= '0;
          end
        end
      end else begin
        bank_s2  <= bank_s1;
        index_s2 <= index_s1;
        for (int tap = 0; tap < TAPS; tap++) begin
          for (int digit = 0; digit < SAMPLE_DIGITS - 1; digit++) begin
            part_s2[digit][tap] <= coef_s1[tap] *
                $signed({1'b0, sample_s1[tap][DIGIT_W*digit+:DIGIT_W]})
                + ((digit == 0 && tap == TAPS - 1) ? INTERP_HALF : PART_W'(0));
          end
          part_s2[SAMPLE_DIGITS-1][tap] <= coef_s1[tap] *
              $signed(sample_s1[tap][SAMPLE_W-1-:SAMPLE_TOP_W]);
        end
      end
    end

    // Add the four taps of each digit
    logic signed [ COLUMN_W-1:0] column_s3[SAMPLE_DIGITS];
    logic                        bank_s3;
    logic        [WIN_IDX_W-1:0] index_s3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_s3  <= 1'b0;
        index_s3 <= '0;
        for (int digit = 0; digit < SAMPLE_DIGITS; digit++) begin
          column_s3[digit] <= '0;
        end
      end else begin
        bank_s3  <= bank_s2;
        index_s3 <= index_s2;
        for (int digit = 0; digit < SAMPLE_DIGITS; digit++) begin
          column_s3[digit] <= COLUMN_W'(part_s2[digit][0]) + COLUMN_W'(part_s2[digit][1])
              + COLUMN_W'(part_s2[digit][2]) + COLUMN_W'(part_s2[digit][3]);
        end
      end
    end

    // Join the digits in pairs
    logic signed [   HALF_W-1:0] half_s4  [2];
    logic                        bank_s4;
    logic        [WIN_IDX_W-1:0] index_s4;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_s4  <= 1'b0;
        index_s4 <= '0;
        half_s4  <= '{default: '0};
      end else begin
        bank_s4  <= bank_s3;
        index_s4 <= index_s3;
        for (int half = 0; half < 2; half++) begin
          half_s4[half] <= HALF_W'(column_s3[2*half])
              + (HALF_W'(column_s3[2*half+1]) <<< DIGIT_W);
        end
      end
    end

    // Join the halves and read the window
    logic signed [ACC_W-1:0] sum_s5;
    logic        [WIN_W-1:0] weight_s5;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_s5    <= '0;
        weight_s5 <= '0;
      end else begin
        sum_s5    <= ACC_W'(half_s4[0]) + (ACC_W'(half_s4[1]) <<< (2 * DIGIT_W));
        weight_s5 <= win[bank_s4][index_s4];
      end
    end

    // Saturate the filter output
    logic signed [ROUNDED_W-1:0] rounded;
    logic                        clip_s6;
    logic signed [ INTERP_W-1:0] interp_s6;
    logic        [    WIN_W-1:0] weight_s6;

    assign rounded = ROUNDED_W'(sum_s5 >>> INTERP_FRAC);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clip_s6   <= 1'b0;
        interp_s6 <= '0;
        weight_s6 <= '0;
      end else begin
        clip_s6   <= (rounded > INTERP_MAX) || (rounded < INTERP_MIN);
        weight_s6 <= weight_s5;
        if (rounded > INTERP_MAX) begin
          interp_s6 <= INTERP_W'(INTERP_MAX);
        end else if (rounded < INTERP_MIN) begin
          interp_s6 <= INTERP_W'(INTERP_MIN);
        end else begin
          interp_s6 <= INTERP_W'(rounded);
        end
      end
    end

    // Multiply by the digits of the window value, with the rounding half of
    // the main term in the lowest digit
    logic signed [WEIGHT_PART_W-1:0] weight_part_s7[WEIGHT_DIGITS];
    logic                            clip_s7;
    logic signed [     INTERP_W-1:0] interp_s7;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_part_s7 <= '{default: '0};
        clip_s7        <= 1'b0;
        interp_s7      <= '0;
      end else begin
        for (int digit = 0; digit < WEIGHT_DIGITS; digit++) begin
          weight_part_s7[digit] <= interp_s6 * $signed({1'b0, weight_s6[DIGIT_W*digit+:DIGIT_W]})
              + ((digit == 0) ? APOD_HALF : WEIGHT_PART_W'(0));
        end
        clip_s7   <= clip_s6;
        interp_s7 <= interp_s6;
      end
    end

    // Join the digits in pairs
    logic signed [WEIGHT_HALF_W-1:0] weight_half_s8[2];
    logic                            clip_s8;
    logic signed [     INTERP_W-1:0] interp_s8;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_half_s8 <= '{default: '0};
        clip_s8        <= 1'b0;
        interp_s8      <= '0;
      end else begin
        for (int half = 0; half < 2; half++) begin
          weight_half_s8[half] <= WEIGHT_HALF_W'(weight_part_s7[2*half])
              + (WEIGHT_HALF_W'(weight_part_s7[2*half+1]) <<< DIGIT_W);
        end
        clip_s8   <= clip_s7;
        interp_s8 <= interp_s7;
      end
    end

    // Join the halves and drop the fraction
    logic signed [    WEIGHTED_W-1:0] weighted;
    logic signed [MAIN_ROUNDED_W-1:0] main_rounded_s9;
    logic                             clip_s9;
    logic signed [      INTERP_W-1:0] interp_s9;

    assign weighted = WEIGHTED_W'(weight_half_s8[0])
        + (WEIGHTED_W'(weight_half_s8[1]) <<< (2 * DIGIT_W));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        main_rounded_s9 <= '0;
        clip_s9         <= 1'b0;
        interp_s9       <= '0;
      end else begin
        main_rounded_s9 <= MAIN_ROUNDED_W'(weighted >>> APOD_FRAC);
        clip_s9         <= clip_s8;
        interp_s9       <= interp_s8;
      end
    end

    // Saturate the main term and route the terms
    logic                     main_clip;
    logic signed [TERM_W-1:0] main_term;
    rsp_t                     term;

    assign main_clip = (main_rounded_s9 > MAIN_MAX) || (main_rounded_s9 < MAIN_MIN);

    always_comb begin
      if (main_rounded_s9 > MAIN_MAX) begin
        main_term = TERM_W'(MAIN_MAX);
      end else if (main_rounded_s9 < MAIN_MIN) begin
        main_term = TERM_W'(MAIN_MIN);
      end else begin
        main_term = TERM_W'(main_rounded_s9);
      end
    end

    always_comb begin
      term       = '0;
      term.valid = side[PIPE-1].valid;
      if (side[PIPE-1].active) begin
        term.main = main_term;
        if (side[PIPE-1].dax_b) begin
          term.dax_b = interp_s9;
        end else begin
          term.dax_a = interp_s9;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_o[lane]     <= '0;
        saturated[lane] <= 1'b0;
      end else begin
        rsp_o[lane]     <= term;
        saturated[lane] <= side[PIPE-1].active && (clip_s9 || main_clip);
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
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) req_i[lane].valid |-> slot_i.valid)
    else $error("request on lane %0d outside a slot", lane);

    a_term_in_slot :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rsp_o[lane].valid |-> slot_o.valid)
    else $error("term on lane %0d outside a slot", lane);

    a_inactive_zero :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        !g_lane[lane].side[PIPE-1].active |=> (rsp_o[lane].main == '0) && (rsp_o[lane].dax_a == '0)
        && (rsp_o[lane].dax_b == '0))
    else $error("inactive context on lane %0d gives a nonzero term", lane);
  end

  a_table_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(coef_hit && win_hit))
  else $error("table request decoded twice");
`endif

endmodule
