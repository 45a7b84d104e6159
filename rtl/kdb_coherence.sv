// Coherence weighting

module kdb_coherence
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter type req_t = kdb_sum_t,
    parameter type rsp_t = kdb_wsum_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             enable_i,
    input  kdb_line_t [CFG.line_entries-1:0] line_tab_i,
    input  req_t                             sum_i,
    output rsp_t                             wsum_o,
    output kdb_evt_t                         evt_o
);

  localparam int BEAMS = CFG.beams;
  localparam int BEAM_IDX_W = (BEAMS > 1) ? $clog2(BEAMS) : 1;
  localparam int AB_W = 24;
  localparam int PROD_W = 2 * AB_W;
  localparam int WINDOW_W = PROD_W + 5;
  localparam int SEG_W = 6;
  localparam int INDEX_W = 5;
  localparam int HALF_MIN = 2;
  localparam int HALF_MAX = 16;
  localparam int CENTER = COH_DELAY + 1;
  localparam int HISTORY = CENTER + HALF_MAX + 1;
  localparam int HIST_AW = $clog2(HISTORY);
  localparam int SETS = (BEAMS > 1) ? 2 : 1;
  localparam int MUL_STAGES = 5;
  localparam int TERMS = 3;
  localparam int TERM_AB = 0;
  localparam int TERM_AA = 1;
  localparam int TERM_BB = 2;
  localparam int LOW_W = WINDOW_W / 2;
  localparam int HIGH_W = WINDOW_W - LOW_W;
  localparam int CONTEXT_PHASE = 8;
  localparam int CONTEXT_BANKS = 2;

  // Schedule within a tick: each beam reads its history twice and writes it
  // once, and two beams share a multiplier set, three products per beam. The
  // window sums are ready after the multiplier, the addend register and both
  // halves of the add.
  function automatic int read_phase(int beam);
    return 1 + 3 * (beam / 2) + (beam % 2);
  endfunction

  function automatic int write_phase(int beam);
    return 3 + (beam % 2);
  endfunction

  function automatic int ready_phase(int beam);
    return read_phase(beam) + 7 + MUL_STAGES;
  endfunction

  localparam int TICK_PHASES = ready_phase(BEAMS - 1);

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_ENTER = 2'd1,
    OP_LEAVE = 2'd2,
    OP_NEXT  = 2'd3
  } op_e;

  typedef struct packed {
    logic [SEG_W-1:0]       seg;
    logic signed [AB_W-1:0] a;
    logic signed [AB_W-1:0] b;
  } entry_t;

  typedef struct packed {
    kdb_out_tag_t     tag;
    logic [SEG_W-1:0] seg;
    logic             start;
    logic sample;
  } meta_t;

  kdb_line_t line_in;
  kdb_line_t line_out;
  logic      unused_line_fields;

  // Only the coherence fields of a line are read here
  assign unused_line_fields = ^{line_in, line_out};

  // Tick schedule
  logic [TICK_PHASES:0] phase;

  assign phase[0] = sum_i.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase[TICK_PHASES:1] <= '0;
    end else begin
      phase[TICK_PHASES:1] <= phase[TICK_PHASES-1:0];
    end
  end

  // Split the incoming ticks into segments of one line or of idle ticks
  logic               has_sample;
  logic               new_segment;
  logic [  SEG_W-1:0] seg_in;
  logic [INDEX_W-1:0] index_in;
  logic [INDEX_W-1:0] half_in;
  logic               last_valid;
  logic               last_drop;
  logic [        2:0] last_entry;
  logic [  SEG_W-1:0] seg_count;
  logic [INDEX_W-1:0] index_count;

  function automatic logic [INDEX_W-1:0] window_half(logic [4:0] half);
    if (half < INDEX_W'(HALF_MIN)) return INDEX_W'(HALF_MIN);
    if (half > INDEX_W'(HALF_MAX)) return INDEX_W'(HALF_MAX);
    return half;
  endfunction

  assign line_in = line_tab_i[sum_i.tag.entry];
  assign has_sample = sum_i.tag.valid && !sum_i.tag.drop;
  assign new_segment = sum_i.tag.valid != last_valid || last_drop
                    || (sum_i.tag.valid && (sum_i.tag.first || sum_i.tag.drop
                    || sum_i.tag.entry != last_entry));
  assign seg_in = new_segment ? seg_count + 1'b1 : seg_count;
  assign index_in    = new_segment ? '0
                     : (index_count == INDEX_W'(HALF_MAX) ? index_count : index_count + 1'b1);
  assign half_in = window_half(line_in.coh_window[5:1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid  <= 1'b0;
      last_drop   <= 1'b0;
      last_entry  <= '0;
      seg_count   <= '0;
      index_count <= '0;
    end else if (sum_i.valid) begin
      last_valid  <= sum_i.tag.valid;
      last_drop   <= sum_i.tag.drop;
      last_entry  <= sum_i.tag.entry;
      seg_count   <= seg_in;
      index_count <= index_in;
    end
  end

  // Narrow A and B to 24 bits. Sums of 256 channels of 16-bit terms always
  // fit, so only a faulty upstream can clip, and it is flagged.
  logic signed [ AB_W-1:0] a_narrow  [BEAMS];
  logic signed [ AB_W-1:0] b_narrow  [BEAMS];
  logic        [BEAMS-1:0] a_clipped;
  logic        [BEAMS-1:0] b_clipped;

  function automatic logic signed [AB_W-1:0] sat24(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'((1 << (AB_W - 1)) - 1)) return {1'b0, {(AB_W - 1) {1'b1}}};
    if (value < -SUM_W'(1 << (AB_W - 1))) return {1'b1, {(AB_W - 1) {1'b0}}};
    return AB_W'(value);
  endfunction

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_narrow
    assign a_narrow[beam]  = sat24(sum_i.dax_a[beam]);
    assign b_narrow[beam]  = sat24(sum_i.dax_b[beam]);
    assign a_clipped[beam] = sum_i.dax_a[beam] != SUM_W'(a_narrow[beam]);
    assign b_clipped[beam] = sum_i.dax_b[beam] != SUM_W'(b_narrow[beam]);
  end

  // Capture the incoming tick
  logic signed [ AB_W-1:0] in_a       [BEAMS];
  logic signed [ AB_W-1:0] in_b       [BEAMS];
  logic        [SEG_W-1:0] in_seg;
  logic                    in_take;
  logic                    in_restart;

  always_ff @(posedge clk) begin
    if (sum_i.valid) begin
      for (int beam = 0; beam < BEAMS; beam++) begin
        in_a[beam] <= has_sample ? a_narrow[beam] : '0;
        in_b[beam] <= has_sample ? b_narrow[beam] : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seg     <= '0;
      in_take    <= 1'b0;
      in_restart <= 1'b0;
    end else if (sum_i.valid) begin
      in_seg     <= seg_in;
      in_take    <= has_sample && index_in < half_in;
      in_restart <= new_segment;
    end
  end

  // Delay the tags and main sums by 16 ticks
  meta_t             meta_hist[COH_DELAY];
  logic  [SUM_W-1:0] main_hist[    BEAMS] [COH_DELAY];
  meta_t             meta_out;

  assign meta_out = meta_hist[COH_DELAY-1];
  assign line_out = line_tab_i[meta_out.tag.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tick = 0; tick < COH_DELAY; tick++) begin
        meta_hist[tick] <= '0;
      end
    end else if (sum_i.valid) begin
      meta_hist[0] <= '{tag: sum_i.tag, seg: seg_in, start: new_segment, sample : has_sample};
      for (int tick = 1; tick < COH_DELAY; tick++) begin
        meta_hist[tick] <= meta_hist[tick-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_i.valid) begin
      for (int beam = 0; beam < BEAMS; beam++) begin
        main_hist[beam][0] <= sum_i.main[beam];
        for (int tick = 1; tick < COH_DELAY; tick++) begin
          main_hist[beam][tick] <= main_hist[beam][tick-1];
        end
      end
    end
  end

  // Output sample of this tick and its window. A tick without a sample names
  // a table entry that may hold no line, so its window and epsilon are not
  // read: its window holds only zeros of its own segment at any width.
  meta_t                out_meta;
  logic  [ INDEX_W-1:0] out_half;
  logic                 out_weigh;
  logic  [WEIGHT_W-1:0] out_eps;
  logic  [   SUM_W-1:0] out_main  [BEAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_meta  <= '0;
      out_half  <= INDEX_W'(HALF_MIN);
      out_weigh <= 1'b0;
      out_eps   <= '0;
    end else if (sum_i.valid) begin
      out_meta  <= meta_out;
      out_half  <= meta_out.sample ? window_half(line_out.coh_window[5:1]) : INDEX_W'(HALF_MIN);
      out_weigh <= meta_out.sample && enable_i && line_out.coh_en;
      out_eps   <= meta_out.sample ? line_out.coh_eps : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_i.valid) begin
      for (int beam = 0; beam < BEAMS; beam++) begin
        out_main[beam] <= main_hist[beam][COH_DELAY-1];
      end
    end
  end

  // History ring addresses
  logic [HIST_AW-1:0] write_ptr;
  logic [HIST_AW-1:0] fill_count;
  logic [HIST_AW-1:0] enter_delay;
  logic [HIST_AW-1:0] leave_delay;
  logic [HIST_AW-1:0] enter_addr;
  logic [HIST_AW-1:0] leave_addr;
  logic               enter_filled;
  logic               leave_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= HIST_AW'(HISTORY - 1);
      fill_count <= '0;
    end else if (sum_i.valid) begin
      write_ptr <= (write_ptr == HIST_AW'(HISTORY - 1)) ? '0 : write_ptr + 1'b1;
      if (fill_count != HIST_AW'(HISTORY)) begin
        fill_count <= fill_count + 1'b1;
      end
    end
  end

  function automatic logic [HIST_AW-1:0] ring_back(logic [HIST_AW-1:0] pointer,
                                                   logic [HIST_AW-1:0] delay);
    if (pointer >= delay) return pointer - delay;
    return pointer + HIST_AW'(HISTORY) - delay;
  endfunction

  assign enter_delay  = HIST_AW'(CENTER) - HIST_AW'(out_half);
  assign leave_delay  = HIST_AW'(CENTER) + HIST_AW'(out_half);
  assign enter_addr   = ring_back(write_ptr, enter_delay);
  assign leave_addr   = ring_back(write_ptr, leave_delay);
  assign enter_filled = enter_delay < fill_count;
  assign leave_filled = leave_delay < fill_count;

  // History of A and B per beam
  entry_t rdata[BEAMS];

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_history
    logic                 ce;
    logic                 we;
    logic   [HIST_AW-1:0] addr;
    entry_t               wdata;

    assign we    = phase[write_phase(beam)];
    assign ce    = we || phase[read_phase(beam)] || phase[read_phase(beam)+1];
    assign addr  = we ? write_ptr : (phase[read_phase(beam)] ? enter_addr : leave_addr);
    assign wdata = '{seg: in_seg, a: in_a[beam], b: in_b[beam]};

    kdb_ram_sp #(
        .WORDS(HISTORY),
        .WIDTH($bits(entry_t))
    ) u_history (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata[beam])
    );
  end

  // Issue enter, leave and next operands to each multiplier set
  op_e                          op_kind   [SETS];
  logic        [BEAM_IDX_W-1:0] op_beam   [SETS];
  logic signed [      AB_W-1:0] op_a      [SETS];
  logic signed [      AB_W-1:0] op_b      [SETS];
  logic                         op_load   [SETS];
  logic                         op_restart[SETS];

  for (genvar set = 0; set < SETS; set++) begin : g_issue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_kind[set] <= OP_NONE;
      end else begin
        op_kind[set] <= OP_NONE;
        for (int beam = set; beam < BEAMS; beam += 2) begin
          if (phase[read_phase(beam)+1]) op_kind[set] <= OP_ENTER;
          if (phase[read_phase(beam)+2]) op_kind[set] <= OP_LEAVE;
          if (phase[read_phase(beam)+3]) op_kind[set] <= OP_NEXT;
        end
      end
    end

    // Entries of other segments count as zero
    always_ff @(posedge clk) begin
      for (int beam = set; beam < BEAMS; beam += 2) begin
        if (phase[read_phase(beam)+1]) begin
          op_beam[set] <= BEAM_IDX_W'(beam);
          op_a[set]    <= enter_filled && rdata[beam].seg == out_meta.seg ? rdata[beam].a : '0;
          op_b[set]    <= enter_filled && rdata[beam].seg == out_meta.seg ? rdata[beam].b : '0;
        end
        if (phase[read_phase(beam)+2]) begin
          op_beam[set] <= BEAM_IDX_W'(beam);
          op_a[set]    <= leave_filled && rdata[beam].seg == out_meta.seg ? rdata[beam].a : '0;
          op_b[set]    <= leave_filled && rdata[beam].seg == out_meta.seg ? rdata[beam].b : '0;
        end
        if (phase[read_phase(beam)+3]) begin
          op_beam[set]    <= BEAM_IDX_W'(beam);
          op_a[set]       <= in_take ? in_a[beam] : '0;
          op_b[set]       <= in_take ? in_b[beam] : '0;
          op_load[set]    <= out_meta.start;
          op_restart[set] <= in_restart;
        end
      end
    end
  end

  // Products, one multiplier set per two beams
  op_e                          prod_kind   [SETS];
  logic        [BEAM_IDX_W-1:0] prod_beam   [SETS];
  logic signed [    PROD_W-1:0] prod        [SETS] [TERMS];
  logic        [     TERMS-1:0] prod_leave  [SETS];
  logic                         prod_load   [SETS];
  logic                         prod_restart[SETS];

  for (genvar set = 0; set < SETS; set++) begin : g_product
    op_e                   mul_kind   [1:MUL_STAGES-1];
    logic [BEAM_IDX_W-1:0] mul_beam   [1:MUL_STAGES-1];
    logic                  mul_load   [1:MUL_STAGES-1];
    logic                  mul_restart[1:MUL_STAGES-1];

    kdb_split_mul #(
        .A_W   (AB_W),
        .B_W   (AB_W),
        .STAGES(MUL_STAGES)
    ) u_ab (
        .clk(clk),
        .a_i(op_a[set]),
        .b_i(op_b[set]),
        .p_o(prod[set][TERM_AB])
    );

    kdb_split_mul #(
        .A_W   (AB_W),
        .B_W   (AB_W),
        .STAGES(MUL_STAGES)
    ) u_aa (
        .clk(clk),
        .a_i(op_a[set]),
        .b_i(op_a[set]),
        .p_o(prod[set][TERM_AA])
    );

    kdb_split_mul #(
        .A_W   (AB_W),
        .B_W   (AB_W),
        .STAGES(MUL_STAGES)
    ) u_bb (
        .clk(clk),
        .a_i(op_b[set]),
        .b_i(op_b[set]),
        .p_o(prod[set][TERM_BB])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 1; stage < MUL_STAGES; stage++) begin
          mul_kind[stage] <= OP_NONE;
        end
        prod_kind[set] <= OP_NONE;
      end else begin
        mul_kind[1] <= op_kind[set];
        for (int stage = 2; stage < MUL_STAGES; stage++) begin
          mul_kind[stage] <= mul_kind[stage-1];
        end
        prod_kind[set] <= mul_kind[MUL_STAGES-1];
      end
    end

    // One leave flag per term, each inverting one product
    (* keep *) logic [TERMS-1:0] leave;

    always_ff @(posedge clk) begin
      mul_beam[1]    <= op_beam[set];
      mul_load[1]    <= op_load[set];
      mul_restart[1] <= op_restart[set];
      for (int stage = 2; stage < MUL_STAGES; stage++) begin
        mul_beam[stage]    <= mul_beam[stage-1];
        mul_load[stage]    <= mul_load[stage-1];
        mul_restart[stage] <= mul_restart[stage-1];
      end
      prod_beam[set]    <= mul_beam[MUL_STAGES-1];
      prod_load[set]    <= mul_load[MUL_STAGES-1];
      prod_restart[set] <= mul_restart[MUL_STAGES-1];
      leave             <= {TERMS{mul_kind[MUL_STAGES-1] == OP_LEAVE}};
    end

    assign prod_leave[set] = leave;
  end

  // Register the addends of the window sums, a leaving product inverted with
  // a carry in. The low halves add in the next cycle, the high halves one
  // cycle later with the registered carry.
  logic [ LOW_W-1:0] addend_low [SETS][TERMS];
  logic [HIGH_W-1:0] addend_wait[SETS][TERMS];
  logic [HIGH_W-1:0] addend_high[SETS][TERMS];
  logic              carry_in   [SETS];

  always_ff @(posedge clk) begin
    for (int set = 0; set < SETS; set++) begin
      for (int term = 0; term < TERMS; term++) begin
        {addend_wait[set][term], addend_low[set][term]} <= prod_leave[set][term]
            ? ~WINDOW_W'(prod[set][term]) : WINDOW_W'(prod[set][term]);
        addend_high[set][term] <= addend_wait[set][term];
      end
      carry_in[set] <= prod_kind[set] == OP_LEAVE;
    end
  end

  // Window sums of the output sample and the head of the newest segment. The
  // head is summed as the segment arrives, because its first output needs
  // W/2 samples at once and they all arrive within the 16-tick delay. The
  // window sum takes the entering and leaving products in turn and is
  // replaced by the head sum when a segment starts.
  logic [ LOW_W-1:0] sum_low  [BEAMS][TERMS];
  logic [HIGH_W-1:0] sum_high [BEAMS][TERMS];
  logic [ LOW_W-1:0] next_low [BEAMS][TERMS];
  logic [HIGH_W-1:0] next_high[BEAMS][TERMS];

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_window
    localparam int SET = beam % 2;

    logic             update;
    logic [TERMS-1:0] sum_carry;
    logic [TERMS-1:0] next_carry;

    assign update = prod_kind[SET] != OP_NONE && prod_beam[SET] == BEAM_IDX_W'(beam);

    // Decode the update of this beam once for each term and half, so that
    // every flag drives the enables of one sum. The copies carry the keep
    // attribute, because synthesis would otherwise join them again.
    (* keep *) logic [TERMS-1:0] low_add;
    (* keep *) logic [TERMS-1:0] low_load;
    (* keep *) logic [TERMS-1:0] low_next;
    (* keep *) logic [TERMS-1:0] low_restart;
    (* keep *) logic [TERMS-1:0] high_add;
    (* keep *) logic [TERMS-1:0] high_load;
    (* keep *) logic [TERMS-1:0] high_next;
    (* keep *) logic [TERMS-1:0] high_restart;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_add      <= '0;
        low_load     <= '0;
        low_next     <= '0;
        low_restart  <= '0;
        high_add     <= '0;
        high_load    <= '0;
        high_next    <= '0;
        high_restart <= '0;
      end else begin
        low_add      <= {TERMS{update && prod_kind[SET] != OP_NEXT}};
        low_load     <= {TERMS{update && prod_kind[SET] == OP_NEXT && prod_load[SET]}};
        low_next     <= {TERMS{update && prod_kind[SET] == OP_NEXT}};
        low_restart  <= {TERMS{prod_restart[SET]}};
        high_add     <= low_add;
        high_load    <= low_load;
        high_next    <= low_next;
        high_restart <= low_restart;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int term = 0; term < TERMS; term++) begin
          sum_low[beam][term]   <= '0;
          sum_high[beam][term]  <= '0;
          next_low[beam][term]  <= '0;
          next_high[beam][term] <= '0;
        end
        sum_carry  <= '0;
        next_carry <= '0;
      end else begin
        for (int term = 0; term < TERMS; term++) begin
          if (low_add[term]) begin
            {sum_carry[term], sum_low[beam][term]} <= (LOW_W + 1)'(sum_low[beam][term])
                + (LOW_W + 1)'(addend_low[SET][term]) + (LOW_W + 1)'(carry_in[SET]);
          end
          if (low_load[term]) begin
            sum_low[beam][term] <= next_low[beam][term];
          end
          if (low_next[term]) begin
            if (low_restart[term]) begin
              {next_carry[term], next_low[beam][term]} <= {1'b0, addend_low[SET][term]};
            end else begin
              {next_carry[term], next_low[beam][term]} <= (LOW_W + 1)'(next_low[beam][term])
                  + (LOW_W + 1)'(addend_low[SET][term]);
            end
          end
          if (high_add[term]) begin
            sum_high[beam][term] <= sum_high[beam][term] + addend_high[SET][term]
                + HIGH_W'(sum_carry[term]);
          end
          if (high_load[term]) begin
            sum_high[beam][term] <= next_high[beam][term];
          end
          if (high_next[term]) begin
            if (high_restart[term]) begin
              next_high[beam][term] <= addend_high[SET][term];
            end else begin
              next_high[beam][term] <= next_high[beam][term] + addend_high[SET][term]
                  + HIGH_W'(next_carry[term]);
            end
          end
        end
      end
    end
  end

  // Hold the output context while the beams are weighed, in one bank per
  // tick, as the last beam of a tick is weighed after the context of the
  // next tick is captured. The capture may fall in the cycle of the next
  // tick, which updates the output sample only at the end of that cycle.
  logic                        tick_bank;
  logic         [TICK_PHASES:0] phase_bank;
  kdb_out_tag_t                context_tag   [CONTEXT_BANKS];
  logic                        context_sample[CONTEXT_BANKS];
  logic                        context_weigh [CONTEXT_BANKS];
  logic         [WEIGHT_W-1:0] context_eps   [CONTEXT_BANKS];
  logic         [   SUM_W-1:0] context_main  [CONTEXT_BANKS] [BEAMS];

  assign phase_bank[0] = tick_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_bank <= 1'b0;
      phase_bank[TICK_PHASES:1] <= '0;
    end else begin
      if (sum_i.valid) begin
        tick_bank <= !tick_bank;
      end
      phase_bank[TICK_PHASES:1] <= phase_bank[TICK_PHASES-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < CONTEXT_BANKS; bank++) begin
        context_tag[bank]    <= '0;
        context_sample[bank] <= 1'b0;
        context_weigh[bank]  <= 1'b0;
        context_eps[bank]    <= '0;
      end
    end else if (phase[CONTEXT_PHASE]) begin
      context_tag[phase_bank[CONTEXT_PHASE]]    <= out_meta.tag;
      context_sample[phase_bank[CONTEXT_PHASE]] <= out_meta.sample;
      context_weigh[phase_bank[CONTEXT_PHASE]]  <= out_weigh;
      context_eps[phase_bank[CONTEXT_PHASE]]    <= out_eps;
    end
  end

  always_ff @(posedge clk) begin
    if (phase[CONTEXT_PHASE]) begin
      context_main[phase_bank[CONTEXT_PHASE]] <= out_main;
    end
  end

  // Issue one beam per cycle to the weight pipeline
  logic                         weigh_valid;
  logic        [BEAM_IDX_W-1:0] weigh_beam;
  logic                         weigh_bank;
  logic signed [  WINDOW_W-1:0] weigh_ab;
  logic        [  WINDOW_W-1:0] weigh_aa;
  logic        [  WINDOW_W-1:0] weigh_bb;
  logic        [     SUM_W-1:0] weigh_main;

  always_comb begin
    weigh_valid = 1'b0;
    weigh_beam  = '0;
    weigh_bank  = 1'b0;
    for (int beam = 0; beam < BEAMS; beam++) begin
      if (phase[ready_phase(beam)]) begin
        weigh_valid = 1'b1;
        weigh_beam  = BEAM_IDX_W'(beam);
        weigh_bank  = phase_bank[ready_phase(beam)];
      end
    end
    weigh_ab   = {sum_high[weigh_beam][TERM_AB], sum_low[weigh_beam][TERM_AB]};
    weigh_aa   = {sum_high[weigh_beam][TERM_AA], sum_low[weigh_beam][TERM_AA]};
    weigh_bb   = {sum_high[weigh_beam][TERM_BB], sum_low[weigh_beam][TERM_BB]};
    weigh_main = context_main[weigh_bank][weigh_beam];
  end

  logic                          result_valid;
  logic         [BEAM_IDX_W-1:0] result_beam;
  logic                          result_last;
  kdb_out_tag_t                  result_tag;
  logic         [     SUM_W-1:0] result_main;

  kdb_coh_weight #(
      .WINDOW_W  (WINDOW_W),
      .BEAM_IDX_W(BEAM_IDX_W)
  ) u_weight (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (weigh_valid),
      .beam_i  (weigh_beam),
      .last_i  (weigh_beam == BEAM_IDX_W'(BEAMS - 1)),
      .tag_i   (context_tag[weigh_bank]),
      .ab_i    (weigh_ab),
      .aa_i    (weigh_aa),
      .bb_i    (weigh_bb),
      .main_i  (weigh_main),
      .eps_i   (context_eps[weigh_bank]),
      .weigh_i (context_weigh[weigh_bank]),
      .sample_i(context_sample[weigh_bank]),
      .valid_o (result_valid),
      .beam_o  (result_beam),
      .last_o  (result_last),
      .tag_o   (result_tag),
      .main_o  (result_main)
  );

  // Collect the beams of one tick
  logic                     out_valid;
  kdb_out_tag_t             out_tag;
  logic         [SUM_W-1:0] out_weighted[BEAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= '0;
      for (int beam = 0; beam < BEAMS; beam++) begin
        out_weighted[beam] <= '0;
      end
    end else begin
      out_valid <= result_valid && result_last;
      if (result_valid && result_last) begin
        out_tag <= result_tag;
      end
      if (result_valid) begin
        out_weighted[result_beam] <= result_main;
      end
    end
  end

  always_comb begin
    wsum_o       = '0;
    wsum_o.valid = out_valid;
    wsum_o.tag   = out_tag;
    for (int beam = 0; beam < BEAMS; beam++) begin
      wsum_o.main[beam] = out_weighted[beam];
    end
  end

  // Flag a clipped A or B sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o                     <= '0;
      evt_o.flag[FLAG_SATURATE] <= sum_i.valid && has_sample && |{a_clipped, b_clipped};
    end
  end

`ifndef SYNTHESIS
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sum_i.valid |-> !(|phase[MIN_PERIOD-1:1]))
  else $error("sum ticks closer than %0d cycles", MIN_PERIOD);

  a_schedule_fits :
  assert property (@(posedge clk) CONTEXT_PHASE <= MIN_PERIOD && CONTEXT_PHASE < ready_phase(0)
      && ready_phase(BEAMS - 1) < CONTEXT_PHASE + CONTEXT_BANKS * MIN_PERIOD)
  else $error("coherence schedule does not fit");

  // A line shorter than 16 samples would lose the head of its window
  a_line_length :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sum_i.valid && new_segment && last_valid && !last_drop
      |-> index_count >= INDEX_W'(HALF_MAX - 1))
  else $error("line shorter than %0d samples", HALF_MAX);

  a_window_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sum_i.valid && has_sample && enable_i && line_in.coh_en
      |-> line_in.coh_window >= 6'd4 && line_in.coh_window <= 6'd32 && !line_in.coh_window[0])
  else $error("coherence window %0d out of range", line_in.coh_window);

  a_one_result :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid |-> !$past(out_valid))
  else $error("two weighted ticks in a row");
`endif

endmodule
