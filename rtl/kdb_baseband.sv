// Baseband and output stream

module kdb_baseband
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG   = KDB_CFG_PRODUCT,
    parameter type      req_t = kdb_wsum_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enable_i,
    input  kdb_line_t    [CFG.line_entries-1:0] line_tab_i,
    input  kdb_tab_req_t                        tab_req_i,
    output kdb_tab_rsp_t                        tab_rsp_o,
    input  req_t                                wsum_i,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic         [          2*IQ_W-1:0] m_axis_tdata,
    output logic         [          BEAM_W-1:0] m_axis_tid,
    output logic         [                 1:0] m_axis_tuser,
    output logic                                m_axis_tlast,
    output kdb_evt_t                            evt_o
);

  localparam int DECIM_W = 5;
  localparam int JOBS = 2 * MAX_BEAMS;

  typedef struct packed {
    logic              present;
    logic              drop;
    logic              first;
    logic              last;
    logic              instant;
    logic              first_instant;
    logic              mark;
    logic [2:0]        beams;
    logic [4:0]        cic_shift;
    logic              fir_bank;
    logic [BEAM_W-1:0] beam;
  } slot_side_t;

  typedef struct packed {
    logic       drop;
    logic       first;
    logic       last;
    logic       mark;
    logic [2:0] beams;
  } instant_side_t;

  // Period tick
  // The line number and most line table fields are for other units.
  // verilator lint_off UNUSEDSIGNAL
  kdb_out_tag_t tag;
  logic sample;
  logic turn;

  assign tag    = wsum_i.tag;
  assign sample = enable_i && wsum_i.valid && tag.valid && !tag.drop;
  assign turn   = enable_i && wsum_i.valid && tag.valid && tag.drop;

  // Line parameters, latched at the line's first sample
  kdb_line_t line_q;
  kdb_line_t line;
  // verilator lint_on UNUSEDSIGNAL
  logic [DECIM_W-1:0] count_q;
  logic [DECIM_W-1:0] count;
  logic seen_instant_q;
  logic mark_q;
  logic instant;
  logic first_instant;
  logic mark;

  assign line          = tag.first ? line_tab_i[tag.entry] : line_q;
  assign count         = (tag.first || count_q == line_q.decim - 1'b1) ? '0 : count_q + 1'b1;
  assign instant       = count == line.decim - 1'b1 || tag.last;
  assign first_instant = instant && (tag.first || !seen_instant_q);
  assign mark          = tag.mark || (!tag.first && mark_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q         <= '0;
      count_q        <= '0;
      seen_instant_q <= 1'b0;
      mark_q         <= 1'b0;
    end else if (sample) begin
      if (tag.first) begin
        line_q <= line_tab_i[tag.entry];
      end
      count_q        <= count;
      seen_instant_q <= (seen_instant_q && !tag.first) || instant;
      mark_q         <= mark;
    end
  end

  // Tick record, replayed one beam per cycle
  logic rec_sample_q;
  slot_side_t rec_side_q;
  logic [MAX_BEAMS-1:0][SUM_W-1:0] rec_main_q;
  logic [3:0] rec_gain_q;
  logic [NCO_W-1:0] rec_inc_q;
  logic [MAX_BEAMS-1:0][NCO_W-1:0] rec_phase_q;
  logic slot_busy_q;
  logic [BEAM_W-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_sample_q <= 1'b0;
      rec_side_q   <= '0;
      slot_busy_q  <= 1'b0;
      slot_q       <= '0;
    end else begin
      if (sample || turn) begin
        rec_sample_q <= sample;
        rec_side_q <= '{
            present: 1'b1,
            drop: turn,
            first: sample ? tag.first : 1'b1,
            last: sample ? tag.last : 1'b1,
            instant: sample && instant,
            first_instant: sample ? first_instant : 1'b1,
            mark: sample ? mark : 1'b1,
            beams: sample ? line.beams : line_tab_i[tag.entry].beams,
            cic_shift: line.cic_shift,
            fir_bank: line.fir_bank,
            beam: '0
        };
        slot_busy_q <= 1'b1;
        slot_q <= '0;
      end else if (slot_busy_q) begin
        slot_q <= slot_q + 1'b1;
        if (slot_q == BEAM_W'(MAX_BEAMS - 1)) begin
          slot_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample) begin
      rec_main_q  <= wsum_i.main;
      rec_gain_q  <= line.gain_shift;
      rec_inc_q   <= line.nco_inc;
      rec_phase_q <= line.nco_phase;
    end
  end

  // Gain, NCO and mixer
  slot_side_t mix_side_in;
  slot_side_t mix_side_out;
  logic mix_valid;
  logic signed [MIX_W-1:0] mix_i;
  logic signed [MIX_W-1:0] mix_q;
  logic mix_sat;

  always_comb begin
    mix_side_in         = rec_side_q;
    mix_side_in.present = slot_busy_q;
    mix_side_in.beam    = slot_q;
  end

  kdb_nco_mixer #(
      .side_t(slot_side_t)
  ) u_nco_mixer (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (slot_busy_q && rec_sample_q),
      .first_i     (rec_side_q.first),
      .active_i    ({1'b0, slot_q} < rec_side_q.beams),
      .beam_i      (slot_q),
      .sum_i       (rec_main_q[slot_q]),
      .gain_shift_i(rec_gain_q),
      .nco_inc_i   (rec_inc_q),
      .nco_phase_i (rec_phase_q[slot_q]),
      .side_i      (mix_side_in),
      .valid_o     (mix_valid),
      .i_o         (mix_i),
      .q_o         (mix_q),
      .side_o      (mix_side_out),
      .sat_o       (mix_sat)
  );

  // CIC
  // The CIC has used the shift and the first-sample flag by its output.
  // verilator lint_off UNUSEDSIGNAL
  slot_side_t cic_side_out;
  // verilator lint_on UNUSEDSIGNAL
  logic cic_valid;
  logic signed [1:0][FIR_IN_W-1:0] cic_data;
  logic cic_sat;

  kdb_cic #(
      .side_t(slot_side_t)
  ) u_cic (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_i        (mix_valid),
      .first_i        (mix_side_out.first),
      .instant_i      (mix_side_out.instant),
      .first_instant_i(mix_side_out.first_instant),
      .beam_i         (mix_side_out.beam),
      .data_i         ({mix_q, mix_i}),
      .shift_i        (mix_side_out.cic_shift),
      .side_i         (mix_side_out),
      .valid_o        (cic_valid),
      .data_o         (cic_data),
      .side_o         (cic_side_out),
      .sat_o          (cic_sat)
  );

  // Gather the beams of an instant
  logic gather_last;
  logic fir_valid_q;
  logic signed [JOBS-1:0][FIR_IN_W-1:0] gather_q;
  instant_side_t fir_side_in;
  logic gather_bank_q;

  assign gather_last = cic_side_out.present && (cic_side_out.instant || cic_side_out.drop)
      && cic_side_out.beam == BEAM_W'(MAX_BEAMS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_q   <= 1'b0;
      fir_side_in   <= '0;
      gather_bank_q <= 1'b0;
    end else begin
      fir_valid_q <= gather_last;
      if (gather_last) begin
        fir_side_in <= '{
            drop: cic_side_out.drop,
            first: cic_side_out.first_instant,
            last: cic_side_out.last,
            mark: cic_side_out.mark,
            beams: cic_side_out.beams
        };
        gather_bank_q <= cic_side_out.fir_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cic_side_out.present) begin
      gather_q[2*cic_side_out.beam]   <= cic_valid ? cic_data[0] : '0;
      gather_q[2*cic_side_out.beam+1] <= cic_valid ? cic_data[1] : '0;
    end
  end

  // FIR
  instant_side_t fir_side_out;
  logic out_valid;
  logic signed [JOBS-1:0][IQ_W-1:0] out_data;
  logic fir_sat;

  kdb_fir #(
      .side_t(instant_side_t)
  ) u_fir (
      .clk      (clk),
      .rst_n    (rst_n),
      .tab_req_i(tab_req_i),
      .tab_rsp_o(tab_rsp_o),
      .valid_i  (fir_valid_q),
      .drop_i   (fir_side_in.drop),
      .first_i  (fir_side_in.first),
      .last_i   (fir_side_in.last),
      .bank_i   (gather_bank_q),
      .data_i   (gather_q),
      .side_i   (fir_side_in),
      .valid_o  (out_valid),
      .data_o   (out_data),
      .side_o   (fir_side_out),
      .sat_o    (fir_sat)
  );

  // Output FIFO and stream
  kdb_evt_t fifo_evt;

  kdb_out_fifo #(
      .CFG(CFG)
  ) u_out_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (enable_i),
      .valid_i      (out_valid),
      .drop_i       (fir_side_out.drop),
      .first_i      (fir_side_out.first),
      .last_i       (fir_side_out.last),
      .mark_i       (fir_side_out.mark),
      .beams_i      (fir_side_out.beams),
      .data_i       (out_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .evt_o        (fifo_evt)
  );

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o                     <= fifo_evt;
      evt_o.flag[FLAG_SATURATE] <= mix_sat || cic_sat || fir_sat;
    end
  end

`ifndef SYNTHESIS
  a_tick_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (sample || turn) |-> !slot_busy_q)
  else $error("period ticks closer than the beam replay");

  logic [IDX_W-1:0] prev_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_n_q <= '0;
    end else if (sample) begin
      prev_n_q <= tag.n;
    end
  end

  a_consecutive_outputs :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sample && !tag.first |-> tag.n == prev_n_q + 1'b1)
  else $error("output index skipped within a line");

  a_decim_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      sample && tag.first |-> line.decim >= DECIM_W'(2) && line.decim <= DECIM_W'(16))
  else $error("decimation outside 2 to 16");

  a_first_index :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sample && tag.first |-> tag.n == 0)
  else $error("line started at a nonzero output index");
`endif

endmodule
