// Sample ring buffer

module kdb_sample_buf
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT,
    parameter type req_t = kdb_tap_req_t,
    parameter type rsp_t = kdb_tap_rsp_t,
    localparam int LANES = CFG.channels * CFG.beams / SLOTS
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       sample_we_i,
    input  logic      [     RING_AW-1:0]               sample_addr_i,
    input  logic      [CFG.channels-1:0][SAMPLE_W-1:0] sample_data_i,
    input  kdb_slot_t                                  slot_i,
    input  req_t                                       req_i        [LANES],
    output kdb_slot_t                                  slot_o,
    output rsp_t                                       rsp_o        [LANES]
);

  localparam int CHANNELS = CFG.channels;
  localparam int BEAMS = CFG.beams;
  localparam int BEAM_SHIFT = $clog2(BEAMS);
  localparam int LANE_CHANNELS = SLOTS / BEAMS;
  localparam int WORD_AW = RING_AW - 2;
  localparam int OFFSET_W = 2;

  // Per period the product makes 1,024 tap reads and 64 sample writes. They are
  // served as 512 word reads (two per context) and 16 word writes over 128 banks
  // in eight cycles, 528 of 1,024 bank slots. A bank sees at most four reads and
  // one write in eight cycles.

  typedef logic [WORD_SAMPLES-1:0][SAMPLE_W-1:0] word_t;

  // Request stage
  req_t                      req_s1        [   LANES];
  req_t                      req_s2        [   LANES];
  kdb_slot_t                 slot_s1;
  kdb_slot_t                 slot_s2;
  logic      [  WORD_AW-1:0] word_s1       [   LANES];
  logic      [  BANK_AW-1:0] even_row      [   LANES];
  logic      [  BANK_AW-1:0] odd_row       [   LANES];
  logic      [ OFFSET_W-1:0] offset_s1     [   LANES];
  logic      [ OFFSET_W-1:0] offset_s2     [   LANES];
  logic      [     TAPS-1:0] zero_s1       [   LANES];
  logic      [     TAPS-1:0] zero_s2       [   LANES];

  // Write staging
  word_t                     staging       [CHANNELS];
  logic                      word_done;
  logic      [ CHANNELS-1:0] pending_next;
  logic      [  WORD_AW-1:0] word_next;
  logic      [ CHANNELS-1:0] write_pending;
  logic      [ CHANNELS-1:0] write_go;
  logic      [  WORD_AW-1:0] write_word;

  // Bank ports, each driven straight from a register
  logic      [ CHANNELS-1:0] read_en;
  logic      [ CHANNELS-1:0] even_ce;
  logic      [ CHANNELS-1:0] even_we;
  logic      [ CHANNELS-1:0] odd_ce;
  logic      [ CHANNELS-1:0] odd_we;
  logic      [  BANK_AW-1:0] even_addr     [CHANNELS];
  logic      [  BANK_AW-1:0] odd_addr      [CHANNELS];
  word_t                     even_rdata    [CHANNELS];
  word_t                     odd_rdata     [CHANNELS];
  logic      [ CHANNELS-1:0] even_first_s2;
  logic      [ CHANNELS-1:0] odd_first_s2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_req
    logic        [RING_AW-1:0] ring_first;
    logic        [WORD_AW-1:0] word_first;
    logic signed [  TAP_W:0] tap_first;
    logic signed [  TAP_W:0] end_distance;

    // Ring address of the first tap
    assign ring_first = slot_i.line_base + req_i[lane].tap0[RING_AW-1:0];
    assign word_first = ring_first[RING_AW-1:OFFSET_W];

    // Rows of the two words in their banks
    assign even_row[lane] = BANK_AW'((word_first + 1'b1) >> 1);
    assign odd_row[lane]  = word_first[WORD_AW-1:1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_s1[lane]    <= '0;
        word_s1[lane]   <= '0;
        offset_s1[lane] <= '0;
      end else begin
        req_s1[lane]    <= req_i[lane];
        word_s1[lane]   <= word_first;
        offset_s1[lane] <= ring_first[OFFSET_W-1:0];
      end
    end

    // Zero taps before the line and past its closed end, during the bank read
    assign tap_first = (TAP_W + 1)'(req_s1[lane].tap0);
    assign end_distance = tap_first - $signed({3'b000, slot_s1.own_end});

    for (genvar tap = 0; tap < TAPS; tap++) begin : g_zero
      assign zero_s1[lane][tap] = !req_s1[lane].valid
          || (tap_first < -(TAP_W + 1)'(tap))
          || (!slot_s1.own_open && (end_distance >= -(TAP_W + 1)'(tap)));
    end
  end

  // Slot sideband
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
      slot_s2 <= '0;
      slot_o  <= '0;
    end else begin
      slot_s1 <= slot_i;
      slot_s2 <= slot_s1;
      slot_o  <= slot_s2;
    end
  end

  // Stage incoming samples
  assign word_done = sample_we_i && (sample_addr_i[OFFSET_W-1:0] == OFFSET_W'(WORD_SAMPLES - 1));
  assign pending_next = word_done ? '1 : write_pending & ~write_go;
  assign word_next = word_done ? sample_addr_i[RING_AW-1:OFFSET_W] : write_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= '0;
      write_word    <= '0;
    end else begin
      write_pending <= pending_next;
      write_word    <= word_next;
    end
  end

  assign write_go = write_pending & ~read_en;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    localparam int LANE = ch / LANE_CHANNELS;
    localparam int LOCAL = ch % LANE_CHANNELS;

    logic read_next;
    logic write_next;

    always_ff @(posedge clk) begin
      if (sample_we_i) begin
        staging[ch][sample_addr_i[OFFSET_W-1:0]] <= sample_data_i[ch];
      end
    end

    // Read in own slots, write in any other cycle. The port values are
    // decided a cycle ahead so that no logic sits between the registers and
    // the macro pins.
    assign read_next = req_i[LANE].valid && slot_i.valid
        && ((slot_i.slot >> BEAM_SHIFT) == SLOT_W'(LOCAL));
    assign write_next = pending_next[ch] && !read_next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_en[ch]   <= 1'b0;
        even_we[ch]   <= 1'b0;
        odd_we[ch]    <= 1'b0;
        even_ce[ch]   <= 1'b0;
        odd_ce[ch]    <= 1'b0;
        even_addr[ch] <= '0;
        odd_addr[ch]  <= '0;
      end else begin
        read_en[ch]   <= read_next;
        even_we[ch]   <= write_next && !word_next[0];
        odd_we[ch]    <= write_next && word_next[0];
        even_ce[ch]   <= read_next || (write_next && !word_next[0]);
        odd_ce[ch]    <= read_next || (write_next && word_next[0]);
        even_addr[ch] <= read_next ? even_row[LANE] : word_next[WORD_AW-1:1];
        odd_addr[ch]  <= read_next ? odd_row[LANE] : word_next[WORD_AW-1:1];
      end
    end

    kdb_ram_sp #(
        .WORDS(BANK_ROWS),
        .WIDTH(BANK_DW)
    ) u_even (
        .clk  (clk),
        .ce   (even_ce[ch]),
        .we   (even_we[ch]),
        .addr (even_addr[ch]),
        .wdata(staging[ch]),
        .rdata(even_rdata[ch])
    );

    kdb_ram_sp #(
        .WORDS(BANK_ROWS),
        .WIDTH(BANK_DW)
    ) u_odd (
        .clk  (clk),
        .ce   (odd_ce[ch]),
        .we   (odd_we[ch]),
        .addr (odd_addr[ch]),
        .wdata(staging[ch]),
        .rdata(odd_rdata[ch])
    );
  end

  // Note which bank of the channel holds the first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_first_s2 <= '0;
      odd_first_s2  <= '0;
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        even_first_s2[ch] <= read_en[ch] && !word_s1[ch/LANE_CHANNELS][0];
        odd_first_s2[ch]  <= read_en[ch] && word_s1[ch/LANE_CHANNELS][0];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_rsp
    word_t first_word;
    word_t second_word;
    logic [2*WORD_SAMPLES-1:0][SAMPLE_W-1:0] window;
    rsp_t rsp;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_s2[lane]    <= '0;
        offset_s2[lane] <= '0;
        zero_s2[lane]   <= '0;
      end else begin
        req_s2[lane]    <= req_s1[lane];
        offset_s2[lane] <= offset_s1[lane];
        zero_s2[lane]   <= zero_s1[lane];
      end
    end

    // Order the two words of the channel that was read. A lane reads at most
    // one of its channels in a cycle, and a lane that read none has all its
    // taps zeroed.
    always_comb begin
      first_word  = '0;
      second_word = '0;
      for (int local_ch = 0; local_ch < LANE_CHANNELS; local_ch++) begin
        first_word |= {BANK_DW{even_first_s2[lane*LANE_CHANNELS+local_ch]}}
            & even_rdata[lane*LANE_CHANNELS+local_ch];
        first_word |= {BANK_DW{odd_first_s2[lane*LANE_CHANNELS+local_ch]}}
            & odd_rdata[lane*LANE_CHANNELS+local_ch];
        second_word |= {BANK_DW{even_first_s2[lane*LANE_CHANNELS+local_ch]}}
            & odd_rdata[lane*LANE_CHANNELS+local_ch];
        second_word |= {BANK_DW{odd_first_s2[lane*LANE_CHANNELS+local_ch]}}
            & even_rdata[lane*LANE_CHANNELS+local_ch];
      end
    end

    assign window = {second_word, first_word};

    // Select four taps
    always_comb begin
      rsp         = '0;
      rsp.valid   = req_s2[lane].valid;
      rsp.phase   = req_s2[lane].phase;
      rsp.active  = req_s2[lane].active;
      rsp.win_idx = req_s2[lane].win_idx;
      rsp.dax_b   = req_s2[lane].dax_b;
      for (int tap = 0; tap < TAPS; tap++) begin
        rsp.taps[tap] = zero_s2[lane][tap] ? '0 : window[{1'b0, offset_s2[lane]}+3'(tap)];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_o[lane] <= '0;
      end else begin
        rsp_o[lane] <= rsp;
      end
    end
  end

`ifndef SYNTHESIS
  // Word of the newest, not yet complete samples
  logic               staging_open;
  logic [WORD_AW-1:0] staging_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_open <= 1'b0;
      staging_word <= '0;
    end else if (sample_we_i) begin
      staging_open <= sample_addr_i[OFFSET_W-1:0] != OFFSET_W'(WORD_SAMPLES - 1);
      staging_word <= sample_addr_i[RING_AW-1:OFFSET_W];
    end
  end

  initial begin
    assert (BEAMS == 1 || BEAMS == 2 || BEAMS == 4)
    else $error("beams must divide the eight lane slots");
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel_check
    localparam int LANE = ch / LANE_CHANNELS;

    logic [TAPS-1:0] stale;

    // Taps that would come from a word not yet in the banks
    always_comb begin
      for (int tap = 0; tap < TAPS; tap++) begin
        logic [ OFFSET_W:0] position;
        logic [WORD_AW-1:0] word;
        position = {1'b0, offset_s1[LANE]} + (OFFSET_W + 1)'(tap);
        word = word_s1[LANE] + WORD_AW'(position[OFFSET_W]);
        stale[tap] = !zero_s1[LANE][tap]
            && ((write_pending[ch] && (word == write_word))
            || (staging_open && (word == staging_word)));
      end
    end

    a_single_port :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        read_en[ch] |-> !even_we[ch] && !odd_we[ch])
    else $error("bank of channel %0d read and written in one cycle", ch);

    a_staging_hold :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        sample_we_i && write_pending[ch] |-> write_go[ch])
    else $error("staging word of channel %0d overwritten before its write", ch);

    a_no_stale_read :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read_en[ch] |-> stale == '0)
    else $error("channel %0d reads a word that is not yet written", ch);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_req_in_slot :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) req_i[lane].valid |-> slot_i.valid)
    else $error("request on lane %0d outside a slot", lane);
  end
`endif

endmodule
