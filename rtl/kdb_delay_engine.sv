// Delay engine of one lane

module kdb_delay_engine
  import kdb_pkg::*;
#(
    parameter type req_t = kdb_tap_req_t,
    localparam int STEP_W = E_W + 2,
    localparam int POS_EXT_W = POS_W + 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ctx_we_i,
    input  logic                           ctx_set_i,
    input  logic           [   SLOT_W-1:0] ctx_slot_i,
    input  kdb_ctx_const_t                 ctx_data_i,
    input  logic                           visit_i,
    input  logic           [   SLOT_W-1:0] visit_slot_i,
    input  logic                           visit_set_i,
    input  logic                           step_first_i,
    input  logic signed    [   STEP_W-1:0] step_common_i,
    input  logic           [    IDX_W-1:0] step_n_i,
    input  logic signed    [POS_EXT_W-1:0] pos_base_i,
    input  logic signed    [POS_EXT_W-1:0] pos_lo_i,
    input  logic signed    [POS_EXT_W-1:0] pos_hi_i,
    input  logic signed    [POS_EXT_W-1:0] pos_min_i,
    input  logic signed    [POS_EXT_W-1:0] pos_max_i,
    output req_t                           req_o,
    output logic                           clamp_o
);

  localparam int STEPS = 17;
  localparam int STEP_MIN = -8;
  localparam int MULT_W = D_W + 5;
  localparam int G_LO_W = FACE_W / 2;
  localparam int LAMBDA_FRAC = 8;
  localparam int LIMIT_W = LAT_W + 1;
  localparam int DIV_STEPS = 7;
  localparam int QUOT_W = DIV_STEPS;
  localparam int REM_W = IDX_W + DIV_STEPS;
  localparam int DIV_LAST = 2 + DIV_STEPS;
  localparam int SUM_LO = 19;
  localparam int TRY_MID = 24;
  localparam int TRY_LAST = 6;
  localparam int HOLD_FIRST = TRY_LAST + 2;
  localparam int WIN_MID = WIN_ENTRIES / 2;

  // Two constant sets and the running state sit in flops, 3,616 bits a lane and about
  // 116 kbit over the 32 product lanes. Flops let setup write one set while the lane
  // reads the other in the same cycle.
  kdb_ctx_const_t              const_q  [    2] [SLOTS];
  logic           [   D_W-1:0] state_d_q[SLOTS];
  logic signed    [   E_W-1:0] state_e_q[SLOTS];
  logic signed    [FACE_W-1:0] state_g_q[SLOTS];

  always_ff @(posedge clk) begin
    if (ctx_we_i) begin
      const_q[ctx_set_i][ctx_slot_i] <= ctx_data_i;
    end
  end

  // Stage 1: read the visited context
  logic                        go_1;
  logic           [SLOT_W-1:0] slot_1;
  kdb_ctx_const_t              const_1;
  logic           [   D_W-1:0] d_1;
  logic signed    [   E_W-1:0] e_1;
  logic signed    [FACE_W-1:0] g_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_1 <= 1'b0;
    end else begin
      go_1 <= visit_i;
    end
  end

  always_ff @(posedge clk) begin
    slot_1  <= visit_slot_i;
    const_1 <= const_q[visit_set_i][visit_slot_i];
    d_1     <= state_d_q[visit_slot_i];
    e_1     <= state_e_q[visit_slot_i];
    g_1     <= state_g_q[visit_slot_i];
  end

  // Stage 2: carry-save sum of the error step, facing term, start of the window division
  typedef struct packed {
    logic enabled;
    logic dax_b;
  } late_t;

  // Window division of |lambda| by 4n. The two low bits of |lambda| only add to the
  // remainder, so it divides |lambda| / 4 by n. A quotient of 128 or more does not fit
  // the seven steps and is flagged as over before them.
  typedef struct packed {
    logic                 ap_fixed;
    logic [WIN_IDX_W-1:0] fixed_idx;
    logic                 neg;
    logic                 zero;
    logic                 over;
    logic                 frac;
    logic [IDX_W-1:0]     n;
    logic [REM_W-1:0]     rem;
    logic [QUOT_W-1:0]    quot;
  } div_t;

  logic                            go_2;
  logic                            first_2;
  logic        [       SLOT_W-1:0] slot_2;
  late_t                           late_2;
  logic signed [        GEO_W-1:0] alpha_2;
  logic signed [      LIMIT_W-1:0] lat_1;
  logic signed [      LIMIT_W-1:0] limit_1;
  logic signed [      LIMIT_W-1:0] over_limit_1;
  logic        [        LAT_W-1:0] mag_1;
  logic        [        REM_W-1:0] dividend_1;
  logic        [          D_W-1:0] d_2;
  logic        [       STEP_W-1:0] step_e_1;
  logic        [       STEP_W-1:0] step_a_1;
  logic        [       STEP_W-1:0] step_common_1;
  logic        [       STEP_W-1:0] save_2;
  logic        [       STEP_W-1:0] carry_2;
  logic        [         G_LO_W:0] g_lo_2;
  logic        [FACE_W-G_LO_W-1:0] g_hi_2;
  logic signed [       FACE_W-1:0] beta_1;
  logic                            inside_2;
  div_t                            div_q        [0:DIV_STEPS];

  assign lat_1        = LIMIT_W'(const_1.lat);
  assign limit_1      = LIMIT_W'({step_n_i, LAMBDA_FRAC'(0)});
  assign over_limit_1 = limit_1 <<< 1;
  assign mag_1        = LAT_W'(lat_1 < 0 ? -lat_1 : lat_1);
  // Cut to the remainder width, which holds every dividend that is not over
  assign dividend_1   = REM_W'(mag_1 >> 2);
  assign beta_1       = FACE_W'(const_1.beta);
  // The first visit of a line starts the error sum from E0 with a zero step, and
  // stage 7 then takes the step of zero
  assign step_e_1      = STEP_W'(step_first_i ? const_1.e0 : e_1);
  assign step_a_1      = step_first_i ? '0 : STEP_W'(const_1.a);
  assign step_common_1 = step_first_i ? '0 : STEP_W'(step_common_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_2 <= 1'b0;
    end else begin
      go_2 <= go_1;
    end
  end

  always_ff @(posedge clk) begin
    first_2 <= step_first_i;
    slot_2 <= slot_1;
    late_2 <= '{enabled: const_1.enabled, dax_b: const_1.dax_b};
    alpha_2 <= const_1.alpha;
    d_2 <= step_first_i ? const_1.d0 : d_1;
    // Facing sum in two halves, the carry is added in stage 3
    g_lo_2 <= (G_LO_W + 1)'(g_1[G_LO_W-1:0]) + (G_LO_W + 1)'(beta_1[G_LO_W-1:0]);
    g_hi_2 <= g_1[FACE_W-1:G_LO_W] + beta_1[FACE_W-1:G_LO_W];
    inside_2 <= const_1.ap_fixed ? const_1.fixed_active : lat_1 <= limit_1 && lat_1 >= -limit_1;
    div_q[0] <= '{
        ap_fixed: const_1.ap_fixed,
        fixed_idx: const_1.fixed_idx,
        neg: lat_1 < 0,
        zero: step_n_i == '0,
        over: lat_1 >= over_limit_1 || lat_1 <= -over_limit_1,
        frac: const_1.lat[1:0] != '0,
        n: step_n_i,
        rem: dividend_1,
        quot: '0
    };
  end

  // E + a + common in carry-save form
  (* keep *)
  always_ff @(posedge clk) begin
    save_2  <= step_e_1 ^ step_a_1 ^ step_common_1;
    carry_2 <= ((step_e_1 & step_a_1) | (step_e_1 & step_common_1) | (step_a_1 & step_common_1)) << 1;
  end

  // Stages 3 to 9: one compare and subtract of the window division each
  for (genvar k = 1; k <= DIV_STEPS; k++) begin : g_div
    logic [REM_W-1:0] divisor;
    logic             fits;

    assign divisor = REM_W'(div_q[k-1].n) << (DIV_STEPS - k);
    assign fits    = div_q[k-1].rem >= divisor;

    always_ff @(posedge clk) begin
      div_q[k]      <= div_q[k-1];
      div_q[k].rem  <= fits ? div_q[k-1].rem - divisor : div_q[k-1].rem;
      div_q[k].quot <= {div_q[k-1].quot[QUOT_W-2:0], fits};
    end
  end

  // Stages 3 to 6: error sum, trial products and trial errors. The error is added in
  // parts of at most 19 bits, and the carry between two parts waits a stage. The new
  // delay state is written in stage 7, before the slot comes round again eight
  // cycles after its read.
  typedef struct packed {
    logic                     first;
    logic [SLOT_W-1:0]        slot;
    late_t                    late;
    logic                     in_aperture;
    logic                     facing;
  } track_t;

  logic                       go_q    [3:TRY_LAST];
  track_t                     track_q [3:TRY_LAST];
  logic        [     D_W-1:0] d_3;
  logic        [     D_W-1:0] d_4;
  logic        [     D_W-1:0] d_5;
  logic signed [  FACE_W-1:0] g_sum_2;
  logic signed [  FACE_W-1:0] g_3;
  logic        [    SUM_LO:0] sum_lo_3;
  logic        [STEP_W-SUM_LO-1:0] sum_hi_3;
  logic        [  STEP_W-1:0] sum_4;
  logic signed [  MULT_W-1:0] mult_4  [STEPS];
  logic        [TRY_MID-9:0]  part_lo_5[STEPS];
  logic        [STEP_W-TRY_MID-1:0] part_hi_5[STEPS];
  logic        [         8:0] sum_low_5;
  logic        [         8:0] sum_low_6;
  logic        [STEP_W-10:0]  e_try_6 [STEPS];
  logic        [     D_W-1:0] d_try_6 [STEPS];
  logic                       nonpos_6[STEPS];

  assign g_sum_2 = {g_hi_2 + (FACE_W - G_LO_W)'(g_lo_2[G_LO_W]), g_lo_2[G_LO_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 3; k <= TRY_LAST; k++) go_q[k] <= 1'b0;
    end else begin
      go_q[3] <= go_2;
      for (int k = 3; k < TRY_LAST; k++) go_q[k+1] <= go_q[k];
    end
  end

  always_ff @(posedge clk) begin
    track_q[3] <= '{
        first: first_2,
        slot: slot_2,
        late: late_2,
        in_aperture: inside_2,
        facing: 1'b0
    };
    for (int k = 3; k < TRY_LAST; k++) track_q[k+1] <= track_q[k];
    track_q[4].facing <= g_3 > 0;
    g_3 <= first_2 ? FACE_W'(alpha_2) <<< 1 : g_sum_2;
    d_3 <= d_2;
    d_4 <= d_3;
    d_5 <= d_4;
    sum_low_6 <= sum_low_5;
    for (int k = 0; k < STEPS; k++) begin
      d_try_6[k]  <= d_5 + D_W'(k + STEP_MIN);
      nonpos_6[k] <= $signed(32'(d_5)) + (k + STEP_MIN) <= 0;
    end
  end

  // The keep attribute on these blocks and on stage 2 holds each register where it
  // is written. Synthesis would otherwise move the trial products and part sums into
  // the adders behind them and build the whole add in one cycle.
  (* keep *)
  always_ff @(posedge clk) begin
    sum_lo_3 <= (SUM_LO + 1)'(save_2[SUM_LO-1:0]) + (SUM_LO + 1)'(carry_2[SUM_LO-1:0]);
    sum_hi_3 <= save_2[STEP_W-1:SUM_LO] + carry_2[STEP_W-1:SUM_LO];
  end

  (* keep *)
  always_ff @(posedge clk) begin
    sum_4 <= {sum_hi_3 + (STEP_W - SUM_LO)'(sum_lo_3[SUM_LO]), sum_lo_3[SUM_LO-1:0]};
    for (int k = 0; k < STEPS; k++) begin
      mult_4[k] <= MULT_W'(k + STEP_MIN) * $signed(MULT_W'(d_3)) +
          MULT_W'(((k + STEP_MIN) * (k + STEP_MIN - 1)) >>> 1);
    end
  end

  // Trial errors E + a + common - 512 mult, from bit 9 up in two parts
  (* keep *)
  always_ff @(posedge clk) begin
    sum_low_5 <= sum_4[8:0];
    for (int k = 0; k < STEPS; k++) begin
      part_lo_5[k] <= {1'b0, sum_4[TRY_MID-1:9]} - {1'b0, mult_4[k][TRY_MID-10:0]};
      part_hi_5[k] <= sum_4[STEP_W-1:TRY_MID] - (STEP_W - TRY_MID)'(mult_4[k] >>> (TRY_MID - 9));
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    for (int k = 0; k < STEPS; k++) begin
      e_try_6[k] <= {part_hi_5[k] - (STEP_W - TRY_MID)'(part_lo_5[k][TRY_MID-9]),
                     part_lo_5[k][TRY_MID-10:0]};
    end
  end

  // Stage 7: pick the largest step that keeps E non-negative, update the state
  track_t                          track_6;
  logic        [$clog2(STEPS)-1:0] pick;
  logic        [          D_W-1:0] d_new;
  logic        [     STEP_W-10:0] e_pick;
  logic signed [          E_W-1:0] e_new;

  assign track_6 = track_q[TRY_LAST];

  always_comb begin
    pick = '0;
    for (int k = 1; k < STEPS; k++) begin
      if (nonpos_6[k] || !e_try_6[k][STEP_W-10]) begin
        pick = ($clog2(STEPS))'(k);
      end
    end
    if (track_6.first) begin
      pick = ($clog2(STEPS))'(-STEP_MIN);
    end
  end

  // Select by one compare per step, because pick is five bits wide and an
  // indexed read past the last step is unknown to the equivalence check
  always_comb begin
    d_new  = '0;
    e_pick = '0;
    for (int k = 0; k < STEPS; k++) begin
      d_new  |= {D_W{pick == ($clog2(STEPS))'(k)}} & d_try_6[k];
      e_pick |= {(STEP_W - 9) {pick == ($clog2(STEPS))'(k)}} & e_try_6[k];
    end
    e_new = E_W'({e_pick, sum_low_6});
  end

  // The facing term is written in stage 4 and the delay state in stage 7
  always_ff @(posedge clk) begin
    if (go_q[3]) begin
      state_g_q[track_q[3].slot] <= g_3;
    end
    if (go_q[TRY_LAST]) begin
      state_d_q[track_6.slot] <= d_new;
      state_e_q[track_6.slot] <= e_new;
    end
  end

  typedef struct packed {
    logic              first;
    logic [SLOT_W-1:0] slot;
    logic [D_W-1:0]    d;
    logic              dax_b;
    logic              otherwise;
  } hold_t;

  logic                  go_7;
  hold_t                 hold_7;
  logic signed [E_W-1:0] e_7;
  logic                  limited_7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_7 <= 1'b0;
    end else begin
      go_7 <= go_q[TRY_LAST];
    end
  end

  always_ff @(posedge clk) begin
    hold_7 <= '{
        first: track_6.first,
        slot: track_6.slot,
        d: d_new,
        dax_b: track_6.late.dax_b,
        otherwise: track_6.late.enabled && track_6.in_aperture && track_6.facing
    };
    e_7 <= e_new;
    limited_7 <= !track_6.first && (pick == '0 || pick == ($clog2(STEPS))'(STEPS - 1));
  end

  // Stage 8: hold the new delay index until the window division is done
  logic  go_hold[HOLD_FIRST:DIV_LAST-1];
  hold_t hold_q [HOLD_FIRST:DIV_LAST-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = HOLD_FIRST; k < DIV_LAST; k++) go_hold[k] <= 1'b0;
    end else begin
      go_hold[HOLD_FIRST] <= go_7;
      for (int k = HOLD_FIRST + 1; k < DIV_LAST; k++) go_hold[k] <= go_hold[k-1];
    end
  end

  always_ff @(posedge clk) begin
    hold_q[HOLD_FIRST] <= hold_7;
    for (int k = HOLD_FIRST + 1; k < DIV_LAST; k++) hold_q[k] <= hold_q[k-1];
  end

  // Stage 9: position and window test
  hold_t                       hold_8;
  logic                        go_9;
  logic        [   SLOT_W-1:0] slot_9;
  logic                        first_9;
  logic signed [POS_EXT_W-1:0] pos_9;
  logic signed [POS_EXT_W-1:0] lo_9;
  logic signed [POS_EXT_W-1:0] hi_9;
  logic                        under_9;
  logic                        over_9;
  logic                        dax_b_9;
  logic                        otherwise_9;
  logic signed [POS_EXT_W-1:0] d_ext_8;

  assign hold_8  = hold_q[DIV_LAST-1];
  assign d_ext_8 = POS_EXT_W'(hold_8.d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_9 <= 1'b0;
    end else begin
      go_9 <= go_hold[DIV_LAST-1];
    end
  end

  always_ff @(posedge clk) begin
    slot_9      <= hold_8.slot;
    first_9     <= hold_8.first;
    pos_9       <= pos_base_i + d_ext_8;
    lo_9        <= pos_min_i;
    hi_9        <= pos_max_i;
    under_9     <= d_ext_8 < pos_lo_i;
    over_9      <= d_ext_8 > pos_hi_i;
    dax_b_9     <= hold_8.dax_b;
    otherwise_9 <= hold_8.otherwise;
  end

  // Stage 10: clamp, window index and request
  div_t                        div_9;
  logic signed [POS_EXT_W-1:0] pos_c;
  logic                        clamped;
  logic        [     QUOT_W:0] ceil_9;
  logic        [WIN_IDX_W-1:0] w_9;

  assign div_9   = div_q[DIV_STEPS];
  assign clamped = under_9 || over_9;
  assign pos_c   = under_9 ? lo_9 : over_9 ? hi_9 : pos_9;

  // Window index, 64 + floor(lambda / 4n) clamped to the table. A negative lambda takes
  // the quotient rounded up.
  assign ceil_9  = (QUOT_W + 1)'(div_9.quot) + (QUOT_W + 1)'(div_9.frac || div_9.rem != '0);

  always_comb begin
    if (div_9.ap_fixed) begin
      w_9 = div_9.fixed_idx;
    end else if (div_9.zero) begin
      w_9 = WIN_IDX_W'(WIN_MID);
    end else if (div_9.neg) begin
      w_9 = div_9.over || ceil_9 > (QUOT_W + 1)'(WIN_MID) ? '0 : WIN_IDX_W'(WIN_MID - ceil_9);
    end else begin
      w_9 = div_9.over || div_9.quot >= QUOT_W'(WIN_MID - 1) ?
          WIN_IDX_W'(WIN_ENTRIES - 1) : WIN_IDX_W'(WIN_MID + div_9.quot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_o   <= '0;
      clamp_o <= 1'b0;
    end else begin
      req_o.valid   <= go_9;
      req_o.tap0    <= TAP_W'(pos_c >>> POS_FRAC) - 1'b1;
      req_o.phase   <= pos_c[POS_FRAC-1:0];
      req_o.active  <= otherwise_9 && !clamped;
      req_o.win_idx <= w_9;
      req_o.dax_b   <= dax_b_9;
      clamp_o       <= go_9 && otherwise_9 && clamped;
    end
  end

`ifndef SYNTHESIS
  // Shadow of the last clamped position of every slot
  logic signed [POS_EXT_W-1:0] shadow_pos[SLOTS];
  logic                        shadow_ok [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) shadow_ok[s] <= 1'b0;
    end else if (go_9) begin
      shadow_pos[slot_9] <= pos_c;
      shadow_ok[slot_9]  <= 1'b1;
    end
  end

  a_monotone :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      go_9 && !first_9 && shadow_ok[slot_9] |-> pos_c >= shadow_pos[slot_9])
  else $error("read position of slot %0d went back", slot_9);

  a_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      go_9 && !first_9 && shadow_ok[slot_9] |-> pos_c - shadow_pos[slot_9] <= 16)
  else $error("read position of slot %0d advanced more than one sample", slot_9);

  a_in_window :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) go_9 |-> pos_c >= lo_9 && pos_c <= hi_9)
  else $error("clamped position outside the buffer window");

  a_invariant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      go_7 && !hold_7.first && !limited_7 |->
      (hold_7.d == '0 ? e_7 < 0 : (e_7 >= 0 && e_7 < $signed(
      E_W'({hold_7.d, 9'b0})
  ))))
  else $error("delay error term out of range after an update");

  a_quotient :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      go_9 && !div_9.ap_fixed && !div_9.zero && !div_9.over |-> div_9.rem < REM_W'(div_9.n))
  else $error("window division left a remainder of %0d for n %0d", div_9.rem, div_9.n);

  a_write_not_visited :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      ctx_we_i && visit_i |-> ctx_set_i != visit_set_i)
  else $error("context write into the set in use");
`endif

endmodule
