// Kigoma-DBF shared definitions

package kdb_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned channels;
    int unsigned beams;
    int unsigned line_entries;
    int unsigned fifo_depth;
  } kdb_cfg_t;

  localparam kdb_cfg_t KDB_CFG_PRODUCT = '{
      channels: 64,
      beams: 4,
      line_entries: 8,
      fifo_depth: 2048
  };

  localparam kdb_cfg_t KDB_CFG_LAYOUT = '{
      channels: 16,
      beams: 2,
      line_entries: 8,
      fifo_depth: 2048
  };

  // Schedule
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int MAX_BEAMS = 4;
  localparam int BEAM_W = 2;
  localparam int MIN_PERIOD = 8;

  // Samples and ring buffer
  localparam int SAMPLE_W = 14;
  localparam int RING_SAMPLES = 1024;
  localparam int RING_AW = 10;
  localparam int WORD_SAMPLES = 4;
  localparam int BANK_ROWS = 128;
  localparam int BANK_AW = 7;
  localparam int BANK_DW = WORD_SAMPLES * SAMPLE_W;
  localparam int GUARD_TOP = 10;
  localparam int GUARD_BOTTOM = 1014;
  localparam int HOLDOFF_MIN = 256;
  localparam int HOLDOFF_MAX = 1014;
  localparam int HOLDOFF_RESET = 512;

  // Line geometry and indices
  localparam int LINE_ID_W = 8;
  localparam int DEPTH_W = 15;
  localparam int IDX_W = 14;
  localparam int LSAMPLE_W = 16;
  localparam int DEPTH_MIN = 256;
  localparam int DEPTH_MAX = 16384;

  // Delay tracking
  localparam int POS_FRAC = 4;
  localparam int POS_W = 22;
  localparam int TAP_W = POS_W - POS_FRAC;
  localparam int GEO_W = 34;
  localparam int C_W = 48;
  localparam int BETA_W = 19;
  localparam int LAT_W = 26;
  localparam int D_W = 20;
  localparam int E_W = 36;
  localparam int FACE_W = 36;
  localparam int T_START_W = 16;

  // Interpolation, apodization and sums
  localparam int PHASES = 16;
  localparam int PHASE_W = 4;
  localparam int TAPS = 4;
  localparam int COEF_W = 16;
  localparam int INTERP_W = 16;
  localparam int WIN_ENTRIES = 128;
  localparam int WIN_IDX_W = 7;
  localparam int WIN_W = 16;
  localparam int TERM_W = 24;
  localparam int DAX_W = 16;
  localparam int SUM_W = 32;

  // Cascade
  localparam int CASCADE_W = 64;
  localparam int SUMS_PER_BEAM = 3;

  // Coherence and baseband
  localparam int WEIGHT_W = 16;
  localparam int WEIGHT_ONE = 32768;
  localparam int COH_DELAY = 16;
  localparam int MIX_W = 18;
  localparam int NCO_W = 32;
  localparam int NCO_IDX_W = 12;
  localparam int SINE_W = 16;
  localparam int CIC_IN_W = 18;
  localparam int CIC_STAGES = 3;
  localparam int FIR_TAPS = 31;
  localparam int FIR_COEF_W = 16;
  localparam int FIR_IN_W = 18;
  localparam int IQ_W = 16;

  // Register interface
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;

  // Table access from the register file
  typedef enum logic [1:0] {
    TAB_ELEM = 2'd0,
    TAB_WIN  = 2'd1,
    TAB_COEF = 2'd2,
    TAB_FIR  = 2'd3
  } kdb_table_e;

  typedef struct packed {
    logic              valid;
    logic              write;
    kdb_table_e        table_sel;
    logic [9:0]        index;
    logic [APB_DW-1:0] wdata;
  } kdb_tab_req_t;

  typedef struct packed {logic [APB_DW-1:0] rdata;} kdb_tab_rsp_t;

  // Element table entry
  typedef struct packed {
    logic signed [31:0] x;
    logic signed [31:0] z;
    logic signed [31:0] nx;
    logic signed [31:0] nz;
  } kdb_elem_t;

  // Per-beam descriptor fields
  typedef struct packed {
    logic signed [31:0]          origin_x;
    logic signed [31:0]          origin_z;
    logic signed [31:0]          dir_sin;
    logic signed [31:0]          dir_cos;
    logic signed [T_START_W-1:0] t_start;
    logic [NCO_W-1:0]            nco_phase;
  } kdb_beam_desc_t;

  // Line descriptor as pushed by the host
  typedef struct packed {
    logic [LINE_ID_W-1:0]           line_id;
    logic [2:0]                     beams;
    logic                           ap_mode;
    logic                           win_bank;
    logic                           fir_bank;
    logic                           coh_en;
    logic [2:0]                     dax_log2g;
    logic [DEPTH_W-1:0]             depth;
    logic [31:0]                    scale;
    logic [15:0]                    fnum;
    logic [31:0]                    inv_aperture;
    logic [5:0]                     coh_window;
    logic [WEIGHT_W-1:0]            coh_eps;
    logic [4:0]                     decim;
    logic [3:0]                     gain_shift;
    logic [4:0]                     cic_shift;
    logic [NCO_W-1:0]               nco_inc;
    kdb_beam_desc_t [MAX_BEAMS-1:0] beam;
  } kdb_desc_t;

  // Line parameters held in the line table while a line is in flight
  typedef struct packed {
    logic [LINE_ID_W-1:0]                line_id;
    logic [2:0]                          beams;
    logic                                win_bank;
    logic                                fir_bank;
    logic                                coh_en;
    logic [5:0]                          coh_window;
    logic [WEIGHT_W-1:0]                 coh_eps;
    logic [4:0]                          decim;
    logic [3:0]                          gain_shift;
    logic [4:0]                          cic_shift;
    logic [NCO_W-1:0]                    nco_inc;
    logic [MAX_BEAMS-1:0][NCO_W-1:0]     nco_phase;
    logic [MAX_BEAMS-1:0][T_START_W-1:0] t_start;
  } kdb_line_t;

  // Output tag that follows every output sample through the datapath
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic                 drop;
    logic                 mark;
    logic [2:0]           entry;
    logic [LINE_ID_W-1:0] line_id;
    logic [IDX_W-1:0]     n;
  } kdb_out_tag_t;

  // Period command from the line sequencer
  typedef struct packed {
    logic                 start;
    kdb_out_tag_t         tag;
    logic [LSAMPLE_W-1:0] m;
    logic                 set_sel;
    logic [RING_AW-1:0]   line_base;
    logic [LSAMPLE_W-1:0] own_end;
    logic                 own_open;
  } kdb_period_t;

  // Per-cycle sideband beside the lane data
  typedef struct packed {
    logic                 valid;
    logic [SLOT_W-1:0]    slot;
    kdb_out_tag_t         tag;
    logic [RING_AW-1:0]   line_base;
    logic [LSAMPLE_W-1:0] own_end;
    logic                 own_open;
  } kdb_slot_t;

  // Context constants, written by setup into the shadow set
  typedef struct packed {
    logic                     enabled;
    logic                     dax_b;
    logic                     ap_fixed;
    logic                     fixed_active;
    logic [WIN_IDX_W-1:0]     fixed_idx;
    logic signed [GEO_W-1:0]  a;
    logic signed [LAT_W-1:0]  lat;
    logic signed [GEO_W-1:0]  alpha;
    logic signed [BETA_W-1:0] beta;
    logic [D_W-1:0]           d0;
    logic signed [E_W-1:0]    e0;
  } kdb_ctx_const_t;

  typedef struct packed {
    logic              valid;
    logic              set_sel;
    logic [4:0]        lane;
    logic [SLOT_W-1:0] slot;
    kdb_ctx_const_t    data;
  } kdb_ctx_wr_t;

  // Setup request from the sequencer and its completion
  typedef struct packed {
    logic      valid;
    logic      set_sel;
    kdb_desc_t desc;
  } kdb_setup_req_t;

  typedef struct packed {
    logic        done;
    logic        set_sel;
    logic [15:0] cycles;
  } kdb_setup_rsp_t;

  // Delay generator to sample buffer, one per lane
  typedef struct packed {
    logic                    valid;
    logic signed [TAP_W-1:0] tap0;
    logic [PHASE_W-1:0]      phase;
    logic                    active;
    logic [WIN_IDX_W-1:0]    win_idx;
    logic                    dax_b;
  } kdb_tap_req_t;

  // Sample buffer to interpolation, one per lane
  typedef struct packed {
    logic                          valid;
    logic [TAPS-1:0][SAMPLE_W-1:0] taps;
    logic [PHASE_W-1:0]            phase;
    logic                          active;
    logic [WIN_IDX_W-1:0]          win_idx;
    logic                          dax_b;
  } kdb_tap_rsp_t;

  // Interpolation to summation, one per lane
  typedef struct packed {
    logic                     valid;
    logic signed [TERM_W-1:0] main;
    logic signed [DAX_W-1:0]  dax_a;
    logic signed [DAX_W-1:0]  dax_b;
  } kdb_term_t;

  // Final beam sums per output sample
  typedef struct packed {
    logic                            valid;
    kdb_out_tag_t                    tag;
    logic [MAX_BEAMS-1:0][SUM_W-1:0] main;
    logic [MAX_BEAMS-1:0][SUM_W-1:0] dax_a;
    logic [MAX_BEAMS-1:0][SUM_W-1:0] dax_b;
  } kdb_sum_t;

  // Weighted main sums per output sample
  typedef struct packed {
    logic                            valid;
    kdb_out_tag_t                    tag;
    logic [MAX_BEAMS-1:0][SUM_W-1:0] main;
  } kdb_wsum_t;

  // Cascade beat with its sideband
  typedef struct packed {
    logic                 valid;
    logic [LINE_ID_W-1:0] tag;
    logic                 first;
    logic                 mark;
    logic [CASCADE_W-1:0] data;
  } kdb_cascade_t;

  // Output beat as stored in the FIFO
  typedef struct packed {
    logic [IQ_W-1:0]   q;
    logic [IQ_W-1:0]   i;
    logic [BEAM_W-1:0] beam;
    logic [1:0]        user;
    logic              last;
  } kdb_beat_t;

  // Sticky flag bit positions
  typedef enum int unsigned {
    FLAG_TRIG_EMPTY = 0,
    FLAG_TRIG_FULL  = 1,
    FLAG_ABORT      = 2,
    FLAG_CASCADE    = 3,
    FLAG_SETUP_LATE = 4,
    FLAG_SPACING    = 5,
    FLAG_CLAMP      = 6,
    FLAG_SATURATE   = 7,
    FLAG_FIFO_FULL  = 8,
    FLAG_LINE_DROP  = 9
  } kdb_flag_e;

  localparam int FLAGS = 10;

  // Event pulses into the register file
  typedef struct packed {
    logic [FLAGS-1:0] flag;
    logic             line_done;
    logic             line_aborted;
    logic             trig_ignored;
    logic             line_out;
    logic             line_marked;
    logic             line_dropped;
  } kdb_evt_t;

  // Line table occupancy and tables held by queued or in-flight lines
  typedef struct packed {
    logic [3:0] lines;
    logic       any;
    logic [1:0] win_bank;
    logic [1:0] fir_bank;
  } kdb_use_t;

endpackage
