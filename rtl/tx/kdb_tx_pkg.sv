// Transmit sequencer shared definitions

package kdb_tx_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned elements;
    int unsigned pages;
    int unsigned events;
    int unsigned waveforms;
    int unsigned runs;
    int unsigned instances;
  } kdb_tx_cfg_t;

  localparam kdb_tx_cfg_t KDB_TX_CFG = '{
      elements: 64,
      pages: 2,
      events: 256,
      waveforms: 4,
      runs: 64,
      instances: 4
  };

  localparam kdb_tx_cfg_t KDB_TX_CFG_LAYOUT = '{
      elements: 16,
      pages: 2,
      events: 256,
      waveforms: 4,
      runs: 64,
      instances: 4
  };

  // Indices
  localparam int ELEM_W = 6;
  localparam int GLOBAL_ELEM_W = 8;
  localparam int POSITION_W = 2;
  localparam int EVENT_W = 8;
  localparam int PAGE_W = 1;
  localparam int WAVE_SEL_W = 2;
  localparam int RUN_IDX_W = 6;

  // Geometry, length unit 2^-17 mm
  localparam int COORD_W = 26;
  localparam int TERM_W = 27;
  localparam int DIFF_W = 28;
  localparam int SQUARE_SUM_W = 55;
  localparam int ROOT_W = 30;
  localparam int ROOT_FRAC = 2;
  localparam int SCALE_W = 26;
  localparam int SCALE_FRAC = 34;

  // Time in clocks
  localparam int TREF_W = 32;
  localparam int TREF_FRAC = 14;
  localparam int TAU_FRAC = 16;
  localparam int TAU_W = 40;
  localparam int DELAY_W = 16;
  localparam int DELAY_MAX = 65535;
  localparam int PRI_W = 20;
  localparam int PRI_MIN = 512;
  localparam int OFFSET_W = 20;
  localparam int REPEAT_W = 8;
  localparam int ON_TIME_W = 16;
  localparam int FRAMES_W = 16;
  localparam int COUNT_W = 32;

  // Event timeline, in clocks
  localparam int FIRE_LATENCY = 3;
  localparam int SYNC_LATENCY = 4;
  localparam int HALT_LATENCY = 3;
  localparam int CALC_LIMIT = 256;

  // Waveforms
  localparam int RUN_LEN_W = 10;
  localparam int WAVE_LEN_W = 17;

  // Event memory and staging
  localparam int DESC_W = 256;
  localparam int DESC_WORDS = 8;

  // Register interface
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;

  // Levels of a waveform run, and the pulser code of each
  typedef enum logic [1:0] {
    LEVEL_CLAMP = 2'd0,
    LEVEL_POS   = 2'd1,
    LEVEL_NEG   = 2'd2,
    LEVEL_END   = 2'd3
  } kdb_tx_level_e;

  typedef struct packed {
    kdb_tx_level_e        level;
    logic [RUN_LEN_W-1:0] length;
  } kdb_tx_run_t;

  localparam int RUN_W = $bits(kdb_tx_run_t);

  // Element table entry
  typedef struct packed {
    logic                      disable_element;
    logic signed [COORD_W-1:0] x;
    logic signed [COORD_W-1:0] z;
  } kdb_tx_elem_t;

  // Event descriptor, word w in bits 32w+31:32w
  typedef enum logic [1:0] {
    MODE_FOCUSED  = 2'd0,
    MODE_PLANE    = 2'd1,
    MODE_RESERVED2 = 2'd2,
    MODE_RESERVED3 = 2'd3
  } kdb_tx_mode_e;

  typedef struct packed {
    logic [31:0]              reserved7;
    logic [4:0]               reserved6;
    logic signed [TERM_W-1:0] term_z;
    logic [4:0]               reserved5;
    logic signed [TERM_W-1:0] term_x;
    logic [5:0]               reserved4;
    logic [SCALE_W-1:0]       scale;
    logic [TREF_W-1:0]        t_ref;
    logic [11:0]              reserved2;
    logic [OFFSET_W-1:0]      trigger_offset;
    logic [11:0]              reserved1;
    logic [PRI_W-1:0]         pri;
    logic [GLOBAL_ELEM_W-1:0] last_element;
    logic [GLOBAL_ELEM_W-1:0] first_element;
    logic [REPEAT_W-1:0]      repeats;
    logic [1:0]               reserved0;
    logic                     last_in_frame;
    logic                     trigger_enable;
    logic [WAVE_SEL_W-1:0]    waveform;
    kdb_tx_mode_e             mode;
  } kdb_tx_desc_t;

  // Sync word between instances
  typedef enum logic [1:0] {
    SYNC_NONE    = 2'd0,
    SYNC_PREPARE = 2'd1,
    SYNC_START   = 2'd2,
    SYNC_STOP    = 2'd3
  } kdb_tx_sync_e;

  typedef struct packed {
    logic [EVENT_W-1:0] index;
    logic [PAGE_W-1:0]  page;
    logic               frame;
    kdb_tx_sync_e       command;
  } kdb_tx_sync_t;

  localparam int SYNC_W = $bits(kdb_tx_sync_t);

  // Sticky flag bit positions, the halt causes first
  typedef enum int unsigned {
    FLAG_RANGE    = 0,
    FLAG_OVERRUN  = 1,
    FLAG_BUSY     = 2,
    FLAG_HV_FAULT = 3,
    FLAG_HALT_IN  = 4,
    FLAG_SYNC     = 5,
    FLAG_ABORT    = 6,
    FLAG_SATURATE = 7,
    FLAG_ON_TIME  = 8,
    FLAG_STOPPED  = 9
  } kdb_tx_flag_e;

  localparam int FLAGS = 10;
  localparam int HALT_CAUSES = 7;
  localparam int CAUSE_W = 3;

  // Counter indices
  typedef enum int unsigned {
    COUNT_EVENTS    = 0,
    COUNT_FRAMES    = 1,
    COUNT_SATURATED = 2,
    COUNT_HALTS     = 3
  } kdb_tx_count_e;

  localparam int COUNTERS = COUNT_HALTS + HALT_CAUSES;

  // Event memory port of one page
  typedef struct packed {
    logic               ce;
    logic               we;
    logic [EVENT_W-1:0] addr;
    logic [DESC_W-1:0]  wdata;
  } kdb_tx_ram_req_t;

  typedef struct packed {logic [DESC_W-1:0] rdata;} kdb_tx_ram_rsp_t;

  // Descriptor fetch by the sequencer
  typedef struct packed {
    logic               valid;
    logic [PAGE_W-1:0]  page;
    logic [EVENT_W-1:0] index;
  } kdb_tx_fetch_req_t;

  typedef struct packed {
    logic         valid;
    kdb_tx_desc_t desc;
  } kdb_tx_fetch_rsp_t;

  // Element table read by the delay calculator
  typedef struct packed {
    logic              valid;
    logic [ELEM_W-1:0] index;
  } kdb_tx_elem_req_t;

  typedef struct packed {
    logic              valid;
    logic [ELEM_W-1:0] index;
    kdb_tx_elem_t      entry;
  } kdb_tx_elem_rsp_t;

  // Delay calculation of one event
  typedef struct packed {
    logic         valid;
    kdb_tx_desc_t desc;
  } kdb_tx_calc_req_t;

  typedef struct packed {
    logic               done;
    logic               any_enabled;
    logic [DELAY_W-1:0] largest;
  } kdb_tx_calc_rsp_t;

  // Shadow delay set write
  typedef struct packed {
    logic               valid;
    logic [ELEM_W-1:0]  index;
    logic               enable;
    logic [DELAY_W-1:0] delay;
  } kdb_tx_delay_wr_t;

  // Host port of the element and waveform tables
  typedef struct packed {
    logic                  write;
    logic                  wave;
    logic [WAVE_SEL_W-1:0] bank;
    logic [RUN_IDX_W-1:0]  run;
    logic [ELEM_W-1:0]     entry;
    logic [1:0]            word;
    logic [APB_DW-1:0]     wdata;
  } kdb_tx_table_req_t;

  typedef struct packed {logic [APB_DW-1:0] rdata;} kdb_tx_table_rsp_t;

  // Sequencer to fire unit
  typedef struct packed {
    logic                  start;
    logic [WAVE_SEL_W-1:0] waveform;
    logic                  clamp;
  } kdb_tx_fire_ctrl_t;

  typedef struct packed {
    logic idle;
    logic busy_error;
  } kdb_tx_fire_status_t;

  // Register file to sequencer
  typedef struct packed {
    logic                run;
    logic                run_set;
    logic                abort_request;
    logic                flip;
    logic [PAGE_W-1:0]   page;
    logic [EVENT_W-1:0]  frame_first;
    logic [FRAMES_W-1:0] frames;
  } kdb_tx_ctrl_t;

  // Sequencer state seen by the register file
  typedef struct packed {
    logic              running;
    logic              armed;
    logic              stopping;
    logic              flip_pending;
    logic              ready;
    logic              delays_ready;
    logic [PAGE_W-1:0] page;
  } kdb_tx_seq_status_t;

  // Event pulses into the register file
  typedef struct packed {
    logic [FLAGS-1:0]   flag;
    logic               run_clear;
    logic               halt;
    logic [CAUSE_W-1:0] halt_cause;
    logic [PAGE_W-1:0]  halt_page;
    logic [EVENT_W-1:0] halt_index;
    logic               event_started;
    logic               frame_started;
    logic               saturated;
  } kdb_tx_evt_t;

endpackage
