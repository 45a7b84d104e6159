// Beam summation chain testbench

module tb_beam_sum;
  import kdb_pkg::*;

  parameter bit LAYOUT = 1'b0;
  parameter int PERIODS = 400;
  parameter int SEED = 1;

  localparam kdb_cfg_t CFG = LAYOUT ? KDB_CFG_LAYOUT : KDB_CFG_PRODUCT;
  localparam int LANES = CFG.channels * CFG.beams / SLOTS;
  localparam int BEAMS = CFG.beams;
  localparam int SLICES = 4;
  localparam int WORDS = SUMS_PER_BEAM * BEAMS;
  localparam int BEATS = (WORDS + 1) / 2;
  localparam int WATCHDOG = PERIODS * 16 + 400;
  localparam int HOP_CYCLES = 3;

  localparam int DROP_FIRST_PERIOD = 10;

  typedef logic [2*BEATS-1:0][SUM_W-1:0] words_t;

  typedef struct {
    kdb_out_tag_t     tag;
    logic [BEATS-1:0] marks;
    words_t           words;
    longint           start;
  } expect_t;

  typedef struct {
    bit     active;
    bit     data;
    int     drop_beat;
    words_t words;
  } tamper_t;

  logic         clk;
  logic         rst_n;
  kdb_slot_t    slot                  [SLICES];
  kdb_term_t    term                  [SLICES] [LANES];
  kdb_cascade_t cascade_in            [SLICES];
  kdb_cascade_t cascade_out           [SLICES];
  kdb_sum_t     sums                  [SLICES];
  kdb_evt_t     evt                   [SLICES];

  int           passed = 0;
  int           failed = 0;
  longint       cycle = 0;

  expect_t      expect_sums           [SLICES] [    $];
  expect_t      expect_beats          [SLICES] [    $];
  tamper_t      tampers               [     $];
  int           directed_drops = 0;
  int           cascade_flags_expected[SLICES];
  int           cascade_flags_seen    [SLICES];
  int           saturate_expected     [SLICES];
  int           saturate_seen         [SLICES];

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Chain of four slices, head first
  for (genvar p = 0; p < SLICES; p++) begin : g_slice
    kdb_beam_sum #(
        .CFG  (CFG),
        .req_t(kdb_term_t),
        .rsp_t(kdb_sum_t)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .position (2'(p)),
        .slot_i   (slot[p]),
        .req_i    (term[p]),
        .cascade_i(cascade_in[p]),
        .cascade_o(cascade_out[p]),
        .sum_o    (sums[p]),
        .evt_o    (evt[p])
    );
  end

  // Feed the head with idle noise that it must ignore
  tamper_t link_tamper;
  int      link_beat;

  always_comb begin
    cascade_in[0]       = '0;
    cascade_in[0].valid = 1'b1;
    cascade_in[0].tag   = 8'hA5;
    cascade_in[0].data  = {CASCADE_W{1'b1}};
    cascade_in[1]       = cascade_out[0];
    if (link_tamper.active && cascade_out[0].valid && link_tamper.data) begin
      cascade_in[1].data = {link_tamper.words[2*link_beat+1], link_tamper.words[2*link_beat]};
    end

    // Zero the link from the drop beat on, as a reset upstream slice does
    if (link_tamper.active && cascade_out[0].valid && link_tamper.drop_beat > 0
        && link_beat >= link_tamper.drop_beat) begin
      cascade_in[1] = '0;
    end
    cascade_in[2] = cascade_out[1];
    cascade_in[3] = cascade_out[2];
  end

  // Apply the tamper record of each head period on the first link. The link
  // state changes on the falling edge to stay clear of the sampling edge.
  initial begin
    int link_count;
    bit pop_pending;
    link_tamper = '{default: 0, words: '0};
    link_beat   = 0;
    link_count  = 0;
    pop_pending = 0;
    forever begin
      @(negedge clk);
      if (pop_pending) begin
        void'(tampers.pop_front());
        pop_pending = 0;
      end
      if (cascade_out[0].valid) begin
        link_tamper = tampers.size() > 0 ? tampers[0] : '{default: 0, words: '0};
        link_beat   = link_count;
        if (link_count == BEATS - 1) begin
          link_count  = 0;
          pop_pending = 1;
        end else begin
          link_count++;
        end
      end
    end
  end

  function automatic logic [SUM_W-1:0] sat_add(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                               ref bit saturated);
    longint total;
    total = longint'($signed(a)) + longint'($signed(b));
    if (total > 64'sd2147483647) begin
      saturated = 1;
      return 32'h7fff_ffff;
    end
    if (total < -64'sd2147483648) begin
      saturated = 1;
      return 32'h8000_0000;
    end
    return total[SUM_W-1:0];
  endfunction

  function automatic logic signed [TERM_W-1:0] random_main(int style);
    case (style)
      0: return TERM_W'($urandom_range(0, (1 << TERM_W) - 1));
      1: return {1'b0, {(TERM_W - 1) {1'b1}}};
      default: return {1'b1, {(TERM_W - 1) {1'b0}}};
    endcase
  endfunction

  function automatic logic signed [DAX_W-1:0] random_dax(int style);
    case (style)
      0: return DAX_W'($urandom_range(0, (1 << DAX_W) - 1));
      1: return {1'b0, {(DAX_W - 1) {1'b1}}};
      default: return {1'b1, {(DAX_W - 1) {1'b0}}};
    endcase
  endfunction

  // Draw one period, drive its eight slots and queue the expected results
  task automatic run_period(int period);
    kdb_out_tag_t             tags          [SLICES];
    kdb_out_tag_t             base;
    words_t                   own           [SLICES];
    kdb_term_t                terms         [SLICES] [SLOTS][LANES];
    int                       scenario;
    int                       victim;
    int                       style;
    int                       gap;
    tamper_t                  tamper;
    bit                       up_valid;
    logic         [      7:0] up_tag;
    bit                       up_first;
    logic         [BEATS-1:0] up_marks;
    logic         [BEATS-1:0] up_beat_valid;
    words_t                   up_words;
    bit                       directed_drop;
    bit                       saturated;

    // Pick the period tag
    base         = '0;
    base.valid   = $urandom_range(0, 9) != 0;
    base.drop    = base.valid && $urandom_range(0, 14) == 0;
    base.first   = base.valid && $urandom_range(0, 7) == 0;
    base.last    = base.valid && $urandom_range(0, 7) == 0;
    base.mark    = base.valid && $urandom_range(0, 9) == 0;
    base.line_id = 8'($urandom_range(0, 255));
    base.entry   = 3'($urandom_range(0, 7));
    base.n       = IDX_W'($urandom_range(0, 16383));
    for (int p = 0; p < SLICES; p++) tags[p] = base;

    // Make one slice disagree now and then
    scenario = $urandom_range(0, 9);

    // Drop the head output after beat 0 in a run of directed periods
    directed_drop = period >= DROP_FIRST_PERIOD && period < DROP_FIRST_PERIOD + BEATS - 1;
    if (directed_drop) begin
      scenario = 4;
      for (int p = 0; p < SLICES; p++) begin
        tags[p].valid = 1'b1;
        tags[p].drop  = 1'b0;
      end
    end
    victim = $urandom_range(0, SLICES - 1);
    if (scenario == 0) tags[victim].line_id = tags[victim].line_id + 8'($urandom_range(1, 255));
    if (scenario == 1) tags[victim].first = !tags[victim].first;
    if (scenario == 2) begin
      tags[victim].valid = !tags[victim].valid;
      tags[victim].drop  = 1'b0;
    end
    if (scenario == 3) tags[victim].mark = 1'b1;

    // Draw lane terms, with full-scale runs to exercise the guard bits
    style = $urandom_range(0, 7);
    for (int p = 0; p < SLICES; p++) begin
      own[p] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        for (int e = 0; e < LANES; e++) begin
          int term_style;
          term_style           = style < 6 ? 0 : style - 5;
          terms[p][s][e].valid = tags[p].valid && !tags[p].drop;
          terms[p][s][e].main  = random_main(term_style);
          terms[p][s][e].dax_a = random_dax(term_style);
          terms[p][s][e].dax_b = random_dax(term_style == 0 ? 0 : 3 - term_style);
          if (terms[p][s][e].valid) begin
            int beam;
            beam = s % BEAMS;
            own[p][3*beam] += SUM_W'(terms[p][s][e].main);
            own[p][3*beam+1] += SUM_W'(terms[p][s][e].dax_a);
            own[p][3*beam+2] += SUM_W'(terms[p][s][e].dax_b);
          end
        end
      end
    end

    // Replace the head output on the first link now and then
    tamper.active = tags[0].valid;
    tamper.data = $urandom_range(0, 5) == 0;
    tamper.drop_beat = 0;
    if (directed_drop) tamper.drop_beat = period - DROP_FIRST_PERIOD + 1;
    else if (scenario == 4 && $urandom_range(0, 1) == 0) begin
      tamper.drop_beat = $urandom_range(1, BEATS - 1);
    end
    for (int w = 0; w < 2 * BEATS; w++) begin
      case ($urandom_range(
          0, 2
      ))
        0: tamper.words[w] = 32'h7fff_ffff - 32'($urandom_range(0, 1000));
        1: tamper.words[w] = 32'h8000_0000 + 32'($urandom_range(0, 1000));
        default: tamper.words[w] = $urandom();
      endcase
      if (w >= WORDS) tamper.words[w] = '0;
    end

    // Reference chain: own plus agreeing upstream, saturated per word. An
    // accepted upstream whose valid drops on a later beat adds zero from that
    // beat on and marks the period.
    for (int p = 0; p < SLICES; p++) begin
      expect_t result;
      bit      mismatch;
      bit      use_up;
      bit      dropped;
      bit      run_mark;
      result.tag   = tags[p];
      result.start = cycle;
      mismatch     = 0;
      use_up       = 0;
      dropped      = 0;
      saturated    = 0;
      if (p > 0 && (tags[p].valid || up_valid)) begin
        mismatch = !(up_valid == tags[p].valid && up_tag == tags[p].line_id
                     && up_first == tags[p].first);
        use_up = up_valid && !mismatch;
      end
      run_mark = tags[p].mark || mismatch;
      for (int beat = 0; beat < BEATS; beat++) begin
        if (use_up && beat > 0 && !up_beat_valid[beat]) begin
          use_up   = 0;
          dropped  = 1;
          run_mark = 1;
        end
        if (use_up) run_mark |= up_marks[beat];
        result.marks[beat] = run_mark;
        for (int w = 2 * beat; w < 2 * beat + 2; w++) begin
          result.words[w] = sat_add(own[p][w], use_up ? up_words[w] : '0, saturated);
        end
      end
      result.tag.mark = run_mark;
      if (mismatch || dropped) cascade_flags_expected[p]++;
      if (dropped && directed_drop) directed_drops++;
      if (saturated && tags[p].valid) saturate_expected[p]++;
      expect_sums[p].push_back(result);
      if (tags[p].valid) expect_beats[p].push_back(result);
      up_valid      = tags[p].valid;
      up_tag        = tags[p].line_id;
      up_first      = tags[p].first;
      up_marks      = result.marks;
      up_beat_valid = '1;
      up_words      = result.words;
      if (p == 0 && tamper.active && tamper.data) up_words = tamper.words;
      if (p == 0 && tamper.active && tamper.drop_beat > 0) begin
        for (int beat = tamper.drop_beat; beat < BEATS; beat++) up_beat_valid[beat] = 1'b0;
      end
    end
    if (tamper.active) tampers.push_back(tamper);

    // Drive the slots, then idle for the rest of the period. Idle lanes keep
    // random data, which must be ignored.
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < SLICES; p++) begin
        slot[p]       <= '0;
        slot[p].valid <= 1'b1;
        slot[p].slot  <= SLOT_W'(s);
        slot[p].tag   <= tags[p];
        for (int e = 0; e < LANES; e++) term[p][e] <= terms[p][s][e];
      end
      @(posedge clk);
    end
    for (int p = 0; p < SLICES; p++) begin
      slot[p] <= '0;
      for (int e = 0; e < LANES; e++) term[p][e] <= '{default: 0, valid: 0};
    end
    gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 12) : $urandom_range(0, 2);
    repeat (gap) @(posedge clk);
  endtask

  // Latency from slot 0 to the first beat and to the sum tick, less one hop per position
  longint beat_latency = -1;
  longint sum_latency = -1;
  int     latency_errors = 0;

  function automatic void check_latency(ref longint reference, input longint value, input int p,
                                        input string what);
    if (reference < 0) begin
      reference = value;
      $display("%s latency: %0d cycles plus %0d per position", what, value, HOP_CYCLES);
    end else if (value != reference) begin
      latency_errors++;
      $error("slice %0d: %s latency %0d, expected %0d", p, what, value, reference);
    end
  endfunction

  // Check every period tick against the reference
  for (genvar p = 0; p < SLICES; p++) begin : g_check
    int beat_index;
    initial beat_index = 0;

    always @(posedge clk) begin
      if (rst_n && sums[p].valid) begin
        expect_t exp;
        bit      good;
        if (expect_sums[p].size() == 0) begin
          $error("slice %0d: unexpected sum tick", p);
          failed++;
        end else begin
          exp  = expect_sums[p].pop_front();
          good = sums[p].tag == exp.tag;
          check_latency(sum_latency, cycle - exp.start - HOP_CYCLES * p, p, "sum");
          for (int beam = 0; beam < MAX_BEAMS; beam++) begin
            logic [SUM_W-1:0] main_ref, a_ref, b_ref;
            main_ref = beam < BEAMS ? exp.words[3*beam] : '0;
            a_ref    = beam < BEAMS ? exp.words[3*beam+1] : '0;
            b_ref    = beam < BEAMS ? exp.words[3*beam+2] : '0;
            good &= sums[p].main[beam] == main_ref && sums[p].dax_a[beam] == a_ref
                 && sums[p].dax_b[beam] == b_ref;
          end
          if (good) passed++;
          else begin
            failed++;
            $error("slice %0d: sum mismatch tag %p expected %p", p, sums[p].tag, exp.tag);
          end
        end
      end

      if (rst_n && cascade_out[p].valid) begin
        expect_t exp;
        logic [CASCADE_W-1:0] data_ref;
        if (expect_beats[p].size() == 0) begin
          $error("slice %0d: unexpected cascade beat", p);
          failed++;
        end else begin
          exp      = expect_beats[p][0];
          data_ref = {exp.words[2*beat_index+1], exp.words[2*beat_index]};
          if (beat_index == 0) check_latency(beat_latency, cycle - exp.start - HOP_CYCLES * p, p, "cascade");
          if (cascade_out[p].data == data_ref && cascade_out[p].tag == exp.tag.line_id
              && cascade_out[p].first == exp.tag.first
              && cascade_out[p].mark == exp.marks[beat_index]) begin
            passed++;
          end else begin
            failed++;
            $error(
                "slice %0d beat %0d: got %h tag %h first %b mark %b, expected %h tag %h first %b mark %b",
                p, beat_index, cascade_out[p].data, cascade_out[p].tag, cascade_out[p].first,
                cascade_out[p].mark, data_ref, exp.tag.line_id, exp.tag.first,
                exp.marks[beat_index]);
          end
          if (beat_index == BEATS - 1) begin
            beat_index = 0;
            void'(expect_beats[p].pop_front());
          end else begin
            beat_index++;
          end
        end
      end

      if (rst_n && evt[p].flag[FLAG_CASCADE]) cascade_flags_seen[p]++;
      if (rst_n && evt[p].flag[FLAG_SATURATE]) saturate_seen[p]++;
    end
  end

  // Run
  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    for (int p = 0; p < SLICES; p++) begin
      slot[p] = '0;
      cascade_flags_expected[p] = 0;
      cascade_flags_seen[p] = 0;
      saturate_expected[p] = 0;
      saturate_seen[p] = 0;
      for (int e = 0; e < LANES; e++) term[p][e] = '{default: 0, valid: 0};
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("tb_beam_sum: %0d channels, %0d beams, %0d lanes, %0d periods", CFG.channels, BEAMS,
             LANES, PERIODS);
    for (int period = 0; period < PERIODS; period++) begin
      run_period(period);
      if (period % 100 == 99)
        $display("period %0d: %0d passed, %0d failed", period + 1, passed, failed);
    end
    repeat (40) @(posedge clk);

    // Every queued result must have come out
    for (int p = 0; p < SLICES; p++) begin
      if (expect_sums[p].size() != 0 || expect_beats[p].size() != 0) begin
        failed++;
        $error("slice %0d: %0d sums and %0d beat groups missing", p, expect_sums[p].size(),
               expect_beats[p].size());
      end else passed++;
      if (cascade_flags_seen[p] == cascade_flags_expected[p]) passed++;
      else begin
        failed++;
        $error("slice %0d: %0d cascade flags, expected %0d", p, cascade_flags_seen[p],
               cascade_flags_expected[p]);
      end
      if (saturate_seen[p] == saturate_expected[p]) passed++;
      else begin
        failed++;
        $error("slice %0d: %0d saturate flags, expected %0d", p, saturate_seen[p],
               saturate_expected[p]);
      end
      $display("slice %0d: %0d cascade flags, %0d saturate flags", p, cascade_flags_seen[p],
               saturate_seen[p]);
    end

    // Every directed drop must have met an accepted upstream
    if (directed_drops == BEATS - 1) begin
      passed++;
      $display("cascade drop: %0d directed periods lost their upstream from beats 1 to %0d",
               directed_drops, BEATS - 1);
    end else begin
      failed++;
      $error("cascade drop: %0d directed periods lost their upstream, expected %0d",
             directed_drops, BEATS - 1);
    end

    // Each hop costs the same number of cycles
    if (latency_errors == 0 && beat_latency >= 0 && sum_latency >= 0) begin
      passed++;
      $display("hop timing: %0d cycles per position on every period", HOP_CYCLES);
    end else begin
      failed++;
      $error("hop timing: %0d latency errors", latency_errors);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_beam_sum failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("watchdog: run did not finish in %0d cycles", WATCHDOG);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_beam_sum watchdog");
  end

endmodule
