// Color-flow register file

module kdb_cf_regs
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type settings_t = kdb_cf_settings_t,
    parameter type coef_req_t = kdb_cf_coef_req_t,
    parameter type coef_rsp_t = kdb_cf_coef_rsp_t,
    parameter type page_evt_t = kdb_cf_page_evt_t,
    parameter type events_t = kdb_cf_events_t,
    parameter type status_t = kdb_cf_status_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [  APB_AW-1:0] paddr,
    input  logic [  APB_DW-1:0] pwdata,
    input  logic [APB_DW/8-1:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [  APB_DW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output settings_t           settings_o,
    input  coef_req_t           coef_req_i,
    output coef_rsp_t           coef_rsp_o,
    input  page_evt_t           ingest_page_i,
    input  page_evt_t           clutter_page_i,
    input  events_t             events_i,
    input  status_t             status_i,
    output logic                irq_o
);

  // Define register offsets
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_VERSION = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_FLAGS = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_IRQ_MASK = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_SHAPE = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_GATES = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_HOLD = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_PAGE_SEL = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_THRESHOLD = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_COUNTERS = 12'h040;

  // Define identity and layout
  localparam logic [APB_DW-1:0] BLOCK_ID = 32'h4B44_4346;
  localparam logic [7:0] VERSION_MAJOR = 8'd0;
  localparam logic [7:0] VERSION_MINOR = 8'd1;
  localparam int PAGES = 2;
  localparam int COLUMNS = ROUNDS_MAX;
  localparam int ROWS = ROUNDS_MAX;
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int ROW_SEL_W = $clog2(ROWS);
  localparam int USE_W = 3;
  localparam logic [COUNT32_W-1:0] COUNT_MAX = '1;

  // Name the counters in address order
  typedef enum int unsigned {
    COUNT_DELIVERED = 0,
    COUNT_LOST      = 1,
    COUNT_STOPPED   = 2,
    COUNT_IDLE      = 3,
    COUNT_DROPPED   = 4,
    COUNT_SHORT     = 5,
    COUNT_LONG      = 6,
    COUNT_MARKED    = 7,
    COUNT_FILLED    = 8
  } counter_e;

  localparam int COUNTERS = 9;
  localparam int COUNTER_W = $clog2(COUNTERS);

  // Reset values of the settings
  localparam logic [N_W-1:0] ROUNDS_RESET = N_W'(8);
  localparam logic [N_W-1:0] ROWS_RESET = N_W'(2);
  localparam logic [L_W-1:0] LINES_RESET = L_W'(1);
  localparam logic [B_W-1:0] BEAMS_RESET = B_W'(1);
  localparam logic [D_W-1:0] GATES_RESET = D_W'(256);
  localparam logic [W_W-1:0] WINDOW_RESET = W_W'(1);
  localparam logic [HOLD_W-1:0] HOLD_RESET = HOLD_W'(1024);

  typedef enum logic [3:0] {
    SEL_ID,
    SEL_CONFIG,
    SEL_VERSION,
    SEL_CTRL,
    SEL_STATUS,
    SEL_FLAGS,
    SEL_IRQ_MASK,
    SEL_SHAPE,
    SEL_GATES,
    SEL_HOLD,
    SEL_PAGE_SEL,
    SEL_THRESHOLD,
    SEL_COUNTER,
    SEL_COEF
  } reg_sel_e;

  typedef struct packed {
    logic                 hit;
    logic                 read_only;
    reg_sel_e             sel;
    logic [COUNTER_W-1:0] counter;
    logic                 page;
    logic [COLUMN_W-1:0]  column;
    logic [ROW_SEL_W-1:0] row;
  } decode_t;

  // Decode an address
  function automatic decode_t decode(input logic [APB_AW-1:0] addr);
    decode_t result;
    result           = '0;
    result.sel       = SEL_ID;
    result.hit       = 1'b1;
    result.read_only = 1'b1;
    result.page      = addr[11];
    result.column    = addr[9:6];
    result.row       = addr[5:2];
    result.counter   = COUNTER_W'(addr[5:2]);
    if (addr[1:0] != 2'b00) begin
      result.hit = 1'b0;
    end else if (addr[11] != addr[10]) begin
      result.sel       = SEL_COEF;
      result.read_only = 1'b0;
    end else if (addr[11:10] == 2'b11) begin
      result.hit = 1'b0;
    end else if (addr[9:6] == ADDR_COUNTERS[9:6]) begin
      result.sel = SEL_COUNTER;
      result.hit = int'(addr[5:2]) < COUNTERS;
    end else begin
      case (addr)
        ADDR_ID:      result.sel = SEL_ID;
        ADDR_CONFIG:  result.sel = SEL_CONFIG;
        ADDR_VERSION: result.sel = SEL_VERSION;
        ADDR_STATUS:  result.sel = SEL_STATUS;
        default: begin
          result.read_only = 1'b0;
          case (addr)
            ADDR_CTRL:      result.sel = SEL_CTRL;
            ADDR_FLAGS:     result.sel = SEL_FLAGS;
            ADDR_IRQ_MASK:  result.sel = SEL_IRQ_MASK;
            ADDR_SHAPE:     result.sel = SEL_SHAPE;
            ADDR_GATES:     result.sel = SEL_GATES;
            ADDR_HOLD:      result.sel = SEL_HOLD;
            ADDR_PAGE_SEL:  result.sel = SEL_PAGE_SEL;
            ADDR_THRESHOLD: result.sel = SEL_THRESHOLD;
            default:        result.hit = 1'b0;
          endcase
        end
      endcase
    end
    return result;
  endfunction

  // Copy the bus each cycle
  // APB holds the request from the setup phase to the end of the access, so
  // this copy equals the ports in every cycle of the access phase. It has no
  // reset and loads every cycle, so it also holds for an access whose setup
  // phase falls in the first cycle after a reset.
  typedef struct packed {
    decode_t           decode;
    logic              write;
    logic              strobe_ok;
    logic [APB_DW-1:0] wdata;
  } bus_t;

  bus_t bus_q;

  always_ff @(posedge clk) begin
    bus_q.decode    <= decode(paddr);
    bus_q.write     <= pwrite;
    bus_q.strobe_ok <= pstrb == '1;
    bus_q.wdata     <= pwdata;
  end

  // Declare register state
  logic                                             run_q;
  logic [      FLAGS-1:0]                           flags_q;
  logic [      FLAGS-1:0]                           irq_mask_q;
  logic                                             irq_q;
  logic [        N_W-1:0]                           rounds_q;
  logic [        N_W-1:0]                           rows_q;
  logic [        L_W-1:0]                           lines_q;
  logic [        B_W-1:0]                           beams_q;
  logic [        D_W-1:0]                           gates_q;
  logic [        W_W-1:0]                           window_q;
  logic [     HOLD_W-1:0]                           hold_q;
  logic                                             page_sel_q;
  logic [    POWER_W-1:0]                           threshold_q;
  logic [      PAGES-1:0][ COLUMNS-1:0][ROWS-1:0][COEF_W-1:0] coef_q;
  logic [      PAGES-1:0][   USE_W-1:0]             use_q;
  logic [   COUNTERS-1:0][COUNT32_W-1:0]            count;

  // Track the access phase
  logic                                             pready_q;
  logic                                             access_first;
  logic [     APB_DW-1:0]                           rdata_q;

  assign access_first = psel && penable && !pready_q;

  // Derive the status
  logic [PAGES-1:0] page_busy;
  logic             idle;

  always_comb begin
    for (int p = 0; p < PAGES; p++) page_busy[p] = use_q[p] != '0;
  end

  assign idle = !run_q && page_busy == '0 && !status_i.pipe_busy && !status_i.filling
      && !status_i.holding && !status_i.discarding && !status_i.armed
      && status_i.buffer_state == '0;

  // Select the read value
  logic [APB_DW-1:0] read_value;
  logic [COEF_W-1:0] coef_read;

  assign coef_read = coef_q[bus_q.decode.page][bus_q.decode.column][bus_q.decode.row];

  always_comb begin
    read_value = '0;
    case (bus_q.decode.sel)
      SEL_ID: read_value = BLOCK_ID;
      SEL_CONFIG: begin
        read_value[15:0]  = 16'(CFG.capacity);
        read_value[20:16] = 5'(CFG.lanes);
        read_value[31:24] = 8'(CFG.fifo_depth);
      end
      SEL_VERSION: begin
        read_value[7:0]  = VERSION_MINOR;
        read_value[15:8] = VERSION_MAJOR;
      end
      SEL_CTRL: read_value[0] = run_q;
      SEL_STATUS: begin
        read_value[0]     = idle;
        read_value[1]     = status_i.armed;
        read_value[2]     = status_i.filling;
        read_value[3]     = status_i.holding;
        read_value[4]     = status_i.discarding;
        read_value[9:8]   = status_i.buffer_state[0];
        read_value[11:10] = status_i.buffer_state[1];
        read_value[13:12] = page_busy;
      end
      SEL_FLAGS: read_value[FLAGS-1:0] = flags_q;
      SEL_IRQ_MASK: read_value[FLAGS-1:0] = irq_mask_q;
      SEL_SHAPE: begin
        read_value[4:0]   = rounds_q;
        read_value[12:8]  = rows_q;
        read_value[19:16] = lines_q;
        read_value[26:24] = beams_q;
      end
      SEL_GATES: begin
        read_value[10:0]  = gates_q;
        read_value[19:16] = window_q;
      end
      SEL_HOLD: read_value[HOLD_W-1:0] = hold_q;
      SEL_PAGE_SEL: read_value[0] = page_sel_q;
      SEL_THRESHOLD: read_value[POWER_W-1:0] = threshold_q;
      SEL_COUNTER: begin
        for (int c = 0; c < COUNTERS; c++) begin
          if (int'(bus_q.decode.counter) == c) read_value = count[c];
        end
      end
      SEL_COEF: read_value = {{(APB_DW - COEF_W) {coef_read[COEF_W-1]}}, coef_read};
      default: read_value = '0;
    endcase
  end

  // Time the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      pready_q <= access_first;
      if (access_first) begin
        rdata_q <= bus_q.write || !bus_q.decode.hit ? '0 : read_value;
      end
    end
  end

  // Check the settings for RUN
  // The check takes two stages from the setting flops. A setting written in
  // cycle w is seen by a RUN write no earlier than w + 3, because APB puts a
  // setup phase and a wait state between them.
  logic                       range_ok_q;
  logic [N_W+L_W-1:0]         rounds_lines_q;
  logic [B_W+D_W-1:0]         beams_gates_q;
  logic                       settings_ok_q;
  logic [N_W+L_W+B_W+D_W-1:0] beats;

  assign beats = rounds_lines_q * beams_gates_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_ok_q     <= 1'b0;
      rounds_lines_q <= '0;
      beams_gates_q  <= '0;
      settings_ok_q  <= 1'b0;
    end else begin
      range_ok_q <= int'(rounds_q) >= ROUNDS_MIN && int'(rounds_q) <= ROUNDS_MAX
          && int'(rows_q) >= ROUNDS_MIN && rows_q <= rounds_q && int'(rows_q) <= CFG.lanes
          && int'(lines_q) >= 1 && int'(lines_q) <= LINES_MAX
          && int'(beams_q) >= 1 && int'(beams_q) <= BEAMS_MAX
          && int'(gates_q) >= GATES_MIN && int'(gates_q) <= GATES_MAX
          && int'(window_q) >= 1 && int'(window_q) <= WINDOW_MAX;
      rounds_lines_q <= rounds_q * lines_q;
      beams_gates_q <= beams_q * gates_q;
      settings_ok_q <= range_ok_q && longint'(beats) <= longint'(CFG.capacity);
    end
  end

  // Judge the access
  logic [PAGES-1:0] page_claim;
  logic [PAGES-1:0] page_locked;
  logic             settings_locked;
  logic             run_refused;
  logic             page_refused;
  logic             write_bad;
  logic             access_bad;
  logic             write_ok;

  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      page_claim[p] = (ingest_page_i.claim && int'(ingest_page_i.page) == p)
          || (clutter_page_i.claim && int'(clutter_page_i.page) == p);
      page_locked[p] = page_busy[p] || page_claim[p] || (run_q && int'(page_sel_q) == p);
    end
  end

  assign settings_locked = run_q || !idle;
  assign run_refused = bus_q.decode.sel == SEL_CTRL && bus_q.wdata[0] && !settings_ok_q;
  assign page_refused = bus_q.decode.sel == SEL_COEF && page_locked[bus_q.decode.page];

  always_comb begin
    write_bad = !bus_q.strobe_ok || bus_q.decode.read_only || run_refused || page_refused;
    case (bus_q.decode.sel)
      SEL_SHAPE, SEL_GATES, SEL_HOLD: begin
        if (settings_locked) write_bad = 1'b1;
      end
      default: ;
    endcase
  end

  assign access_bad = !bus_q.decode.hit || (bus_q.write && write_bad);
  assign write_ok = pready_q && bus_q.write && !access_bad;

  // Drive the response
  assign pready = pready_q;
  assign pslverr = pready_q && access_bad;
  assign prdata = pready_q && !bus_q.write ? rdata_q : '0;

  // Flag refused writes that were otherwise whole
  logic write_whole;
  logic run_flag;
  logic page_flag;

  assign write_whole = pready_q && bus_q.write && bus_q.decode.hit && bus_q.strobe_ok;
  assign run_flag = write_whole && run_refused;
  assign page_flag = write_whole && page_refused;

  // Keep run and the settings
  logic write_run;

  assign write_run = write_ok && bus_q.decode.sel == SEL_CTRL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      rounds_q    <= ROUNDS_RESET;
      rows_q      <= ROWS_RESET;
      lines_q     <= LINES_RESET;
      beams_q     <= BEAMS_RESET;
      gates_q     <= GATES_RESET;
      window_q    <= WINDOW_RESET;
      hold_q      <= HOLD_RESET;
      page_sel_q  <= 1'b0;
      threshold_q <= '0;
      irq_mask_q  <= '0;
    end else begin
      if (write_run) begin
        run_q <= bus_q.wdata[0];
      end
      if (write_ok && bus_q.decode.sel == SEL_SHAPE) begin
        rounds_q <= bus_q.wdata[4:0];
        rows_q   <= bus_q.wdata[12:8];
        lines_q  <= bus_q.wdata[19:16];
        beams_q  <= bus_q.wdata[26:24];
      end
      if (write_ok && bus_q.decode.sel == SEL_GATES) begin
        gates_q  <= bus_q.wdata[10:0];
        window_q <= bus_q.wdata[19:16];
      end
      if (write_ok && bus_q.decode.sel == SEL_HOLD) begin
        hold_q <= bus_q.wdata[HOLD_W-1:0];
      end
      if (write_ok && bus_q.decode.sel == SEL_PAGE_SEL) begin
        page_sel_q <= bus_q.wdata[0];
      end
      if (write_ok && bus_q.decode.sel == SEL_THRESHOLD) begin
        threshold_q <= bus_q.wdata[POWER_W-1:0];
      end
      if (write_ok && bus_q.decode.sel == SEL_IRQ_MASK) begin
        irq_mask_q <= bus_q.wdata[FLAGS-1:0];
      end
    end
  end

  always_comb begin
    settings_o               = '0;
    settings_o.run           = run_q;
    settings_o.hold          = hold_q;
    settings_o.ens.rounds    = rounds_q;
    settings_o.ens.rows      = rows_q;
    settings_o.ens.lines     = lines_q;
    settings_o.ens.beams     = beams_q;
    settings_o.ens.gates     = gates_q;
    settings_o.ens.window    = window_q;
    settings_o.ens.page      = page_sel_q;
    settings_o.ens.threshold = threshold_q;
  end

  // Store the filter pages
  logic write_coef;

  assign write_coef = write_ok && bus_q.decode.sel == SEL_COEF;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q <= '0;
    end else if (write_coef) begin
      coef_q[bus_q.decode.page][bus_q.decode.column][bus_q.decode.row] <= bus_q.wdata[COEF_W-1:0];
    end
  end

  // Answer the column reads
  logic [ROWS-1:0][COEF_W-1:0] column_q;

  always_ff @(posedge clk) begin
    if (coef_req_i.valid) begin
      column_q <= coef_q[coef_req_i.page][coef_req_i.column];
    end
  end

  always_comb begin
    coef_rsp_o        = '0;
    coef_rsp_o.column = column_q;
  end

  // Count the users of each page
  logic [PAGES-1:0][1:0] use_up;
  logic [PAGES-1:0][1:0] use_down;

  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      use_up[p] = 2'(ingest_page_i.claim && int'(ingest_page_i.page) == p)
          + 2'(clutter_page_i.claim && int'(clutter_page_i.page) == p);
      use_down[p] = 2'(ingest_page_i.release_page && int'(ingest_page_i.page) == p)
          + 2'(clutter_page_i.release_page && int'(clutter_page_i.page) == p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_q <= '0;
    end else begin
      for (int p = 0; p < PAGES; p++) begin
        use_q[p] <= use_q[p] + USE_W'(use_up[p]) - USE_W'(use_down[p]);
      end
    end
  end

  // Register the event pulses
  events_t events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // Set flags and irq
  logic [FLAGS-1:0] flags_set;
  logic [FLAGS-1:0] flags_clear;

  always_comb begin
    flags_set                 = '0;
    flags_set[FLAG_SETTINGS]  = run_flag;
    flags_set[FLAG_PAGE]      = page_flag;
    flags_set[FLAG_SHORT]     = events_q.short_line;
    flags_set[FLAG_LONG]      = events_q.long_line;
    flags_set[FLAG_MARKED]    = events_q.marked_line;
    flags_set[FLAG_CLOSED]    = events_q.closed;
    flags_set[FLAG_NO_START]  = events_q.no_start;
    flags_set[FLAG_TID]       = events_q.bad_tid;
    flags_set[FLAG_LOST]      = events_q.lost;
    flags_set[FLAG_STOPPED]   = events_q.stopped;
    flags_set[FLAG_IDLE_BEAT] = events_q.idle_beat;
    flags_set[FLAG_DELIVERED] = events_q.delivered;
  end

  assign flags_clear = write_ok && bus_q.decode.sel == SEL_FLAGS ? bus_q.wdata[FLAGS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | flags_set;
      irq_q   <= |(flags_q & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // Count events up to the top
  logic [COUNTERS-1:0] count_step;

  always_comb begin
    count_step                  = '0;
    count_step[COUNT_DELIVERED] = events_q.delivered;
    count_step[COUNT_LOST]      = events_q.lost;
    count_step[COUNT_STOPPED]   = events_q.stopped;
    count_step[COUNT_IDLE]      = events_q.idle_beat;
    count_step[COUNT_DROPPED]   = events_q.bad_tid || events_q.no_start;
    count_step[COUNT_SHORT]     = events_q.short_line;
    count_step[COUNT_LONG]      = events_q.long_line;
    count_step[COUNT_MARKED]    = events_q.marked_line;
    count_step[COUNT_FILLED]    = events_q.filled_line;
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_count
    logic [COUNT32_W-1:0] count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (count_step[c] && count_q != COUNT_MAX) begin
        count_q <= count_q + 1'b1;
      end
    end

    assign count[c] = count_q;
  end

`ifndef SYNTHESIS
  // Mark unused inputs
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // Check the requester holds the bus
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) psel && !penable |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB setup phase not followed by its access phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) psel && penable && !pready |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB access changed before pready");

  // Check the wait state
  a_one_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) access_first |=> pready)
  else $error("access did not complete after one wait state");

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready |=> !pready)
  else $error("pready high for two cycles");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready |-> psel && penable)
  else $error("pready outside an access phase");

  // Check the page use counts
  for (genvar p = 0; p < PAGES; p++) begin : g_use_check
    a_no_underflow :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        int'(use_down[p]) <= int'(use_q[p]) + int'(use_up[p]))
    else $error("page %0d released more often than claimed", p);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        int'(use_q[p]) + int'(use_up[p]) < (1 << USE_W))
    else $error("page %0d claimed too often", p);
  end

  // Check a page in use never changes
  a_page_still :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      write_coef |-> !page_busy[bus_q.decode.page] && !page_claim[bus_q.decode.page])
  else $error("coefficient write to a page in use");

  // Check column reads fall on a page in use
  a_read_in_use :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) coef_req_i.valid |-> page_busy[coef_req_i.page])
  else $error("column read of a page not in use");

  // Check settings hold while not idle
  a_settings_still :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !idle |=>
      $stable(
      {rounds_q, rows_q, lines_q, beams_q, gates_q, window_q, hold_q}
  ))
  else $error("ensemble shape changed while not idle");

  // Check one drop cause per beat
  a_one_drop :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(events_i.bad_tid && events_i.no_start))
  else $error("a beat dropped for two causes");

  // Check counters stay at the top
  logic [COUNTERS-1:0] count_full;

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) count_full[c] = count[c] == COUNT_MAX;
  end

  a_no_wrap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ($past(count_full) & ~count_full) == '0)
  else $error("a counter left its top value");

  initial begin
    assert (CFG.lanes <= ROUNDS_MAX && CFG.capacity <= CAPACITY_MAX && CFG.fifo_depth < 256)
    else $error("configuration does not fit the register map");
  end
`endif

endmodule
