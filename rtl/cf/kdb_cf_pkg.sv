// Color-flow processor shared definitions

package kdb_cf_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned capacity;
    int unsigned macro_words;
    int unsigned lanes;
    int unsigned fifo_depth;
  } kdb_cf_cfg_t;

  localparam kdb_cf_cfg_t KDB_CF_CFG = '{
      capacity: 16384,
      macro_words: 2048,
      lanes: 16,
      fifo_depth: 64
  };

  // Ensemble shape limits
  localparam int ROUNDS_MIN = 2;
  localparam int ROUNDS_MAX = 16;
  localparam int LINES_MAX = 8;
  localparam int BEAMS_MAX = 4;
  localparam int SLOTS_MAX = LINES_MAX * BEAMS_MAX;
  localparam int GATES_MIN = 8;
  localparam int GATES_MAX = 1024;
  localparam int WINDOW_MAX = 8;
  localparam int CAPACITY_MAX = 16384;

  // Setting fields, each wide enough for its largest value
  localparam int N_W = 5;
  localparam int L_W = 4;
  localparam int B_W = 3;
  localparam int D_W = 11;
  localparam int W_W = 4;
  localparam int HOLD_W = 16;

  // Indices
  localparam int ROUND_W = 4;
  localparam int ROW_W = 4;
  localparam int LINE_W = 3;
  localparam int BEAM_W = 2;
  localparam int SLOT_W = 5;
  localparam int GATE_W = 10;
  localparam int ADDR_W = 14;
  localparam int BUFFERS = 2;

  // Input stream, as the slice sends it
  localparam int SAMPLE_W = 16;
  localparam int BEAT_W = 2 * SAMPLE_W;
  localparam int TID_W = 2;
  localparam int TUSER_W = 2;

  // Clutter filter, coefficients signed Q2.14, y keeps six fraction bits
  localparam int COEF_W = 16;
  localparam int COEF_FRAC = 14;
  localparam int LANE_ACC_W = SAMPLE_W + COEF_W + 4;
  localparam int Y_W = 28;
  localparam int Y_FRAC = 6;
  localparam int Y_SHIFT = COEF_FRAC - Y_FRAC;

  // Autocorrelation sums and the clipped window's gate count
  localparam int R_W = 64;
  localparam int COUNT_W = 4;

  // Estimator arithmetic
  localparam int CORDIC_STAGES = 16;
  localparam int CORDIC_W = 34;
  localparam int NORM_MSB = 29;
  localparam int ANGLE_W = 20;
  localparam int LOG_FRAC = 16;
  localparam int LOG_W = 24;
  localparam int TABLE_INDEX_W = 6;
  localparam int TABLE_STEP_W = 10;
  localparam int EXP_SHIFT_MAX = 17;

  // Output beat
  localparam int VELOCITY_W = 16;
  localparam int POWER_W = 16;
  localparam int VARIANCE_W = 16;
  localparam int OUT_W = 64;
  localparam int OUT_TUSER_W = 2;

  // Register interface
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;
  localparam int COUNT32_W = 32;

  // Output beat fields
  typedef struct packed {
    logic [OUT_W-52:0]           reserved;
    logic                        fault;
    logic                        below;
    logic                        zero;
    logic [VARIANCE_W-1:0]       variance;
    logic [POWER_W-1:0]          power;
    logic signed [VELOCITY_W-1:0] velocity;
  } kdb_cf_out_word_t;

  // Settings of one ensemble, sampled at its first written beat
  typedef struct packed {
    logic [N_W-1:0]     rounds;
    logic [N_W-1:0]     rows;
    logic [L_W-1:0]     lines;
    logic [B_W-1:0]     beams;
    logic [D_W-1:0]     gates;
    logic [W_W-1:0]     window;
    logic               page;
    logic [POWER_W-1:0] threshold;
  } kdb_cf_ens_t;

  // Register values seen by the datapath
  typedef struct packed {
    logic              run;
    logic [HOLD_W-1:0] hold;
    kdb_cf_ens_t       ens;
  } kdb_cf_settings_t;

  // Buffer states
  typedef enum logic [1:0] {
    BUF_FREE    = 2'd0,
    BUF_FILLING = 2'd1,
    BUF_FULL    = 2'd2,
    BUF_READING = 2'd3
  } kdb_cf_buf_state_e;

  // Oldest full buffer, offered by the ingest to the reader
  typedef struct packed {
    logic                 valid;
    logic                 buffer;
    kdb_cf_ens_t          ens;
    logic [SLOTS_MAX-1:0] fault;
  } kdb_cf_full_t;

  // Reader takes the offered buffer, and releases it at its last read
  typedef struct packed {
    logic take;
    logic release_buffer;
  } kdb_cf_read_ctl_t;

  // Ensemble memory ports
  typedef struct packed {
    logic              we;
    logic              buffer;
    logic [ADDR_W-1:0] addr;
    logic [BEAT_W-1:0] data;
  } kdb_cf_wr_req_t;

  typedef struct packed {
    logic              re;
    logic              buffer;
    logic [ADDR_W-1:0] addr;
  } kdb_cf_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [BEAT_W-1:0] data;
  } kdb_cf_rd_rsp_t;

  // Clocks from a read request to its data
  localparam int MEM_READ_LATENCY = 2;

  // Filter column read by the lanes, answered one cycle later
  typedef struct packed {
    logic               valid;
    logic               page;
    logic [ROUND_W-1:0] column;
  } kdb_cf_coef_req_t;

  typedef struct packed {logic [ROUNDS_MAX-1:0][COEF_W-1:0] column;} kdb_cf_coef_rsp_t;

  // Page claim and release, counted per page by the register file
  typedef struct packed {
    logic claim;
    logic release_page;
    logic page;
  } kdb_cf_page_evt_t;

  // Gate tag, travels with every y and every sum down to the output
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic               line_first;
    logic               line_last;
    logic               ens_first;
    logic               ens_last;
    logic               fault;
    logic [N_W-1:0]     rows;
    logic [W_W-1:0]     window;
    logic [POWER_W-1:0] threshold;
  } kdb_cf_tag_t;

  // Filter output, one y a cycle, rows 0 to M-1 of a gate in order
  typedef struct packed {
    logic                 valid;
    logic signed [Y_W-1:0] y_i;
    logic signed [Y_W-1:0] y_q;
    logic                 row_first;
    logic                 row_last;
    kdb_cf_tag_t          tag;
  } kdb_cf_y_t;

  // Windowed sums of one gate
  typedef struct packed {
    logic                  valid;
    logic [R_W-1:0]        r0;
    logic signed [R_W-1:0] r1_re;
    logic signed [R_W-1:0] r1_im;
    logic [COUNT_W-1:0]    count;
    kdb_cf_tag_t           tag;
  } kdb_cf_corr_t;

  // Estimates of one gate, in output beat form
  typedef struct packed {
    logic                 valid;
    kdb_cf_out_word_t     data;
    logic [SLOT_W-1:0]    slot;
    logic                 slot_first;
    logic                 slot_last;
    logic                 ens_first;
    logic                 ens_last;
  } kdb_cf_est_t;

  // Event pulses counted and flagged by the register file
  typedef struct packed {
    logic delivered;
    logic idle_beat;
    logic stopped;
    logic lost;
    logic bad_tid;
    logic no_start;
    logic closed;
    logic filled_line;
    logic marked_line;
    logic long_line;
    logic short_line;
  } kdb_cf_events_t;

  // Sticky flag bit positions
  typedef enum int unsigned {
    FLAG_SETTINGS  = 0,
    FLAG_PAGE      = 1,
    FLAG_SHORT     = 2,
    FLAG_LONG      = 3,
    FLAG_MARKED    = 4,
    FLAG_CLOSED    = 5,
    FLAG_NO_START  = 6,
    FLAG_TID       = 7,
    FLAG_LOST      = 8,
    FLAG_STOPPED   = 9,
    FLAG_IDLE_BEAT = 10,
    FLAG_DELIVERED = 11
  } kdb_cf_flag_e;

  localparam int FLAGS = 12;

  // Datapath state seen by the register file
  typedef struct packed {
    logic                                armed;
    logic                                filling;
    logic                                holding;
    logic                                discarding;
    logic [BUFFERS-1:0][1:0]             buffer_state;
    logic                                pipe_busy;
  } kdb_cf_status_t;

endpackage
