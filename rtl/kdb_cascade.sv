// Cascade of partial sums

module kdb_cascade
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter type req_t = kdb_sum_t,
    parameter type rsp_t = kdb_sum_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic         [1:0] position,
    input  req_t               own_i,
    input  kdb_cascade_t       cascade_i,
    output kdb_cascade_t       cascade_o,
    output rsp_t               sum_o,
    output kdb_evt_t           evt_o
);

  localparam int BEAMS = CFG.beams;
  localparam int WORDS = SUMS_PER_BEAM * BEAMS;
  localparam int BEATS = (WORDS + 1) / 2;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int HOP_STAGES = 3;
  localparam int MAX_POSITION = 3;
  localparam int DELAY_STAGES = HOP_STAGES * MAX_POSITION;
  localparam int LOW_W = SUM_W / 2;
  localparam int HIGH_W = SUM_W - LOW_W;

  typedef struct packed {
    logic                 slot;
    logic                 first_beat;
    logic                 last_beat;
    logic [BEAT_W-1:0]    beat;
    kdb_out_tag_t         tag;
    logic [CASCADE_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic                   slot;
    logic                   first_beat;
    logic                   last_beat;
    logic [BEAT_W-1:0]      beat;
    kdb_out_tag_t           tag;
    logic                   mark;
    logic [1:0][LOW_W:0]    low;
    logic [1:0][HIGH_W-1:0] own_high;
    logic [1:0][HIGH_W-1:0] up_high;
  } judged_t;

  // Order the words as M0, A0, B0, M1, ...
  logic [2*BEATS-1:0][SUM_W-1:0] own_words;

  always_comb begin
    own_words = '0;
    for (int beam = 0; beam < BEAMS; beam++) begin
      own_words[SUMS_PER_BEAM*beam]   = own_i.main[beam];
      own_words[SUMS_PER_BEAM*beam+1] = own_i.dax_a[beam];
      own_words[SUMS_PER_BEAM*beam+2] = own_i.dax_b[beam];
    end
  end

  // Send one beat per cycle from a shift register
  logic         [ BEATS-1:0][CASCADE_W-1:0] pending;
  logic         [BEAT_W-1:0]                beat_count;
  logic                                     sending;
  kdb_out_tag_t                             send_tag;
  beat_t                                    send_beat;

  always_ff @(posedge clk) begin
    if (own_i.valid) begin
      pending <= own_words;
    end else if (sending) begin
      pending <= pending >> CASCADE_W;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending    <= 1'b0;
      beat_count <= '0;
      send_tag   <= '0;
    end else begin
      if (own_i.valid) begin
        sending    <= 1'b1;
        beat_count <= '0;
        send_tag   <= own_i.tag;
      end else if (sending) begin
        sending    <= beat_count != BEAT_W'(BEATS - 1);
        beat_count <= beat_count + 1'b1;
      end
    end
  end

  assign send_beat = '{
          slot: sending,
          first_beat: sending && beat_count == '0,
          last_beat: sending && beat_count == BEAT_W'(BEATS - 1),
          beat: beat_count,
          tag: send_tag,
          data: sending ? pending[0] : '0
      };

  // Register the strap to keep its port delay out of the add stage
  logic [1:0] position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else begin
      position_q <= position;
    end
  end

  // Delay own beats by one hop per position
  beat_t delay_line[DELAY_STAGES+1];
  beat_t delay_tap;
  beat_t own_beat;

  assign delay_line[0] = send_beat;

  for (genvar stage = 1; stage <= DELAY_STAGES; stage++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_line[stage] <= '0;
      end else begin
        delay_line[stage] <= delay_line[stage-1];
      end
    end
  end

  // Tap the line once per position, so the two-bit strap selects among four taps
  beat_t hop_tap[MAX_POSITION+1];

  for (genvar hop = 0; hop <= MAX_POSITION; hop++) begin : g_tap
    assign hop_tap[hop] = delay_line[HOP_STAGES*hop];
  end

  assign delay_tap = hop_tap[position_q];

  // Register own and upstream beats for the add
  kdb_cascade_t upstream;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_beat <= '0;
      upstream <= '0;
    end else begin
      own_beat <= delay_tap;
      upstream <= cascade_i;
    end
  end

  // Judge the upstream on the first beat of the period
  logic head;
  logic later_beat;
  logic drop_now;
  logic both_idle;
  logic agree_now;
  logic mismatch_now;
  logic use_now;
  logic mark_now;
  logic use_held;
  logic mark_held;
  logic use_upstream;
  logic beat_mark;

  assign head = position_q == 2'd0;
  assign both_idle = !own_beat.tag.valid && !upstream.valid;
  assign agree_now = upstream.valid == own_beat.tag.valid
                  && upstream.tag == own_beat.tag.line_id
                  && upstream.first == own_beat.tag.first;
  assign mismatch_now = !head && !both_idle && !agree_now;
  assign use_now = !head && upstream.valid && agree_now;
  assign mark_now = own_beat.tag.mark || (use_now && upstream.mark) || mismatch_now;

  // Recheck the upstream valid on later beats
  // An upstream slice that is reset inside a period drops its valid and sends
  // zeros. Stop adding it from that beat on and mark the period, so the lost
  // sums never leave the chain unmarked.
  assign later_beat = own_beat.slot && !own_beat.first_beat;
  assign drop_now = later_beat && use_held && !upstream.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_held  <= 1'b0;
      mark_held <= 1'b0;
    end else if (own_beat.first_beat) begin
      use_held  <= use_now;
      mark_held <= mark_now;
    end else if (later_beat) begin
      use_held  <= use_upstream;
      mark_held <= beat_mark;
    end
  end

  // Collect the mark of every accepted beat
  assign use_upstream = own_beat.first_beat ? use_now : use_held && upstream.valid;
  assign beat_mark = own_beat.first_beat ? mark_now
      : mark_held || (use_upstream && upstream.mark) || drop_now;

  // Add the low halves of the words and carry the high halves
  judged_t judged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged <= '0;
    end else begin
      judged.slot       <= own_beat.slot;
      judged.first_beat <= own_beat.first_beat;
      judged.last_beat  <= own_beat.last_beat;
      judged.beat       <= own_beat.beat;
      judged.tag        <= own_beat.tag;
      judged.mark       <= beat_mark;
      for (int half = 0; half < 2; half++) begin
        logic [SUM_W-1:0] own_word;
        logic [SUM_W-1:0] up_word;
        own_word = own_beat.data[half*SUM_W+:SUM_W];
        up_word  = use_upstream ? upstream.data[half*SUM_W+:SUM_W] : '0;
        judged.low[half]      <= (LOW_W + 1)'(own_word[LOW_W-1:0]) + (LOW_W + 1)'(up_word[LOW_W-1:0]);
        judged.own_high[half] <= own_word[SUM_W-1:LOW_W];
        judged.up_high[half]  <= up_word[SUM_W-1:LOW_W];
      end
    end
  end

  // Add the high halves with the carry and saturate
  logic [1:0][SUM_W-1:0] sum_words;
  logic [1:0]            word_saturated;

  for (genvar half = 0; half < 2; half++) begin : g_word
    logic signed [HIGH_W:0] high;

    assign high = (HIGH_W + 1)'($signed(judged.own_high[half]))
                + (HIGH_W + 1)'($signed(judged.up_high[half]))
                + (HIGH_W + 1)'(judged.low[half][LOW_W]);

    always_comb begin
      word_saturated[half] = high[HIGH_W] != high[HIGH_W-1];
      if (!word_saturated[half]) begin
        sum_words[half] = {high[HIGH_W-1:0], judged.low[half][LOW_W-1:0]};
      end else if (high[HIGH_W]) begin
        sum_words[half] = {1'b1, {(SUM_W - 1) {1'b0}}};
      end else begin
        sum_words[half] = {1'b0, {(SUM_W - 1) {1'b1}}};
      end
    end
  end

  // Drive the downstream beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cascade_o <= '0;
    end else begin
      cascade_o.valid <= judged.slot && judged.tag.valid;
      cascade_o.tag   <= judged.tag.line_id;
      cascade_o.first <= judged.tag.first;
      cascade_o.mark  <= judged.mark;
      cascade_o.data  <= sum_words;
    end
  end

  // Collect the final sums of the period
  logic         [2*BEATS-1:0][SUM_W-1:0] final_words;
  logic                                  final_valid;
  kdb_out_tag_t                          final_tag;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_collect
    always_ff @(posedge clk) begin
      if (judged.slot && judged.beat == BEAT_W'(beat)) begin
        final_words[2*beat]   <= sum_words[0];
        final_words[2*beat+1] <= sum_words[1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
      final_tag   <= '0;
    end else begin
      final_valid <= judged.last_beat;
      if (judged.first_beat) begin
        final_tag      <= judged.tag;
        final_tag.mark <= judged.mark;
      end else if (judged.slot) begin
        final_tag.mark <= final_tag.mark || judged.mark;
      end
    end
  end

  always_comb begin
    sum_o       = '0;
    sum_o.valid = final_valid;
    sum_o.tag   = final_tag;
    for (int beam = 0; beam < BEAMS; beam++) begin
      sum_o.main[beam]  = final_words[SUMS_PER_BEAM*beam];
      sum_o.dax_a[beam] = final_words[SUMS_PER_BEAM*beam+1];
      sum_o.dax_b[beam] = final_words[SUMS_PER_BEAM*beam+2];
    end
  end

  // Raise events, saturation once per period
  logic saturated_held;
  logic saturated_any;
  logic upstream_lost;

  assign saturated_any = judged.tag.valid && |word_saturated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_held <= 1'b0;
    end else if (judged.slot) begin
      saturated_held <= !judged.last_beat && (saturated_any || (saturated_held && !judged.first_beat));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upstream_lost <= 1'b0;
    end else begin
      upstream_lost <= (own_beat.first_beat && mismatch_now) || drop_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o <= '0;
      evt_o.flag[FLAG_CASCADE] <= upstream_lost;
      evt_o.flag[FLAG_SATURATE] <= judged.last_beat
                                && (saturated_any || (saturated_held && !judged.first_beat));
    end
  end

`ifndef SYNTHESIS
  // Count beats of each run on the output
  logic [          3:0] run_count;
  logic                 output_was_valid;
  logic                 upstream_was_valid[HOP_STAGES-1];
  logic [LINE_ID_W-1:0] upstream_was_tag  [HOP_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count          <= '0;
      output_was_valid   <= 1'b0;
      upstream_was_valid <= '{default: 1'b0};
      upstream_was_tag   <= '{default: '0};
    end else begin
      run_count             <= cascade_o.valid ? run_count + 1'b1 : '0;
      output_was_valid      <= cascade_o.valid;
      upstream_was_valid[0] <= upstream.valid;
      upstream_was_tag[0]   <= upstream.tag;
      for (int stage = 1; stage < HOP_STAGES - 1; stage++) begin
        upstream_was_valid[stage] <= upstream_was_valid[stage-1];
        upstream_was_tag[stage]   <= upstream_was_tag[stage-1];
      end
    end
  end

  a_period_gap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      own_i.valid |-> !sending || beat_count == BEAT_W'(BEATS - 1))
  else $error("period started while beats were still being sent");

  a_beat_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      output_was_valid && !cascade_o.valid |-> run_count == 4'(BEATS))
  else $error("cascade run is not %0d beats", BEATS);

  a_beat_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) run_count <= 4'(BEATS))
  else $error("cascade run longer than %0d beats", BEATS);

  // An accepted upstream beat leaves three cycles after it arrived
  a_hop_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      own_beat.slot && use_upstream
      |-> ##(HOP_STAGES - 1) cascade_o.valid && upstream_was_valid[HOP_STAGES-2]
      && upstream_was_tag[HOP_STAGES-2] == cascade_o.tag)
  else $error("hop latency is not %0d cycles", HOP_STAGES);

  // A lost upstream adds zero to the end of the period and marks it
  a_drop_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      later_beat && (!upstream.valid || !use_held) |-> !use_upstream)
  else $error("upstream added after its valid dropped");

  a_drop_marked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      drop_now |=> judged.mark ##1 evt_o.flag[FLAG_CASCADE])
  else $error("dropped upstream left the period unmarked");

  a_mark_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      judged.slot && !judged.last_beat && judged.mark |=> judged.slot && judged.mark)
  else $error("mark cleared inside a period");

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) cascade_o.valid |-> !$isunknown(cascade_o))
  else $error("cascade output unknown");
`endif

endmodule
