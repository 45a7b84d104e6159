// Transmit sequencer register file

module kdb_tx_regs
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG,
    parameter type ctrl_t = kdb_tx_ctrl_t,
    parameter type status_t = kdb_tx_seq_status_t,
    parameter type evt_t = kdb_tx_evt_t,
    parameter type fetch_req_t = kdb_tx_fetch_req_t,
    parameter type fetch_rsp_t = kdb_tx_fetch_rsp_t,
    parameter type ram_req_t = kdb_tx_ram_req_t,
    parameter type ram_rsp_t = kdb_tx_ram_rsp_t,
    parameter type elem_req_t = kdb_tx_elem_req_t,
    parameter type elem_rsp_t = kdb_tx_elem_rsp_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic        [   POSITION_W-1:0]                 position,
    input  logic                                            sync_master,
    input  logic                                            fault_i,
    input  logic                                            tx_active_i,
    input  logic                                            halt_in_i,
    input  logic                                            ready_in_i,
    input  logic                                            psel,
    input  logic                                            penable,
    input  logic                                            pwrite,
    input  logic        [       APB_AW-1:0]                 paddr,
    input  logic        [       APB_DW-1:0]                 pwdata,
    input  logic        [     APB_DW/8-1:0]                 pstrb,
    input  logic        [              2:0]                 pprot,
    output logic        [       APB_DW-1:0]                 prdata,
    output logic                                            pready,
    output logic                                            pslverr,
    output ctrl_t                                           ctrl_o,
    input  status_t                                         status_i,
    input  evt_t                                            evt_i,
    input  fetch_req_t                                      fetch_req_i,
    output fetch_rsp_t                                      fetch_rsp_o,
    output ram_req_t                                        ram_req_o  [CFG.pages],
    input  ram_rsp_t                                        ram_rsp_i  [CFG.pages],
    input  elem_req_t                                       elem_req_i,
    output elem_rsp_t                                       elem_rsp_o,
    output kdb_tx_run_t [CFG.waveforms-1:0][  CFG.runs-1:0] wave_o,
    output logic        [CFG.waveforms-1:0][WAVE_LEN_W-1:0] wave_len_o,
    output logic        [    ON_TIME_W-1:0]                 on_time_o,
    output logic                                            irq_o
);

  // Define register offsets
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_FLAGS = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_IRQ_MASK = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_HALT_EVENT = 12'h01C;
  localparam logic [APB_AW-1:0] ADDR_PAGE = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_FRAME_FIRST = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_FRAMES = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_ON_TIME = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_COMMIT = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_READBACK = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_VERSION = 12'h038;
  localparam logic [APB_AW-1:0] ADDR_WAVE_LEN = 12'h040;
  localparam logic [APB_AW-1:0] ADDR_EVENTS = 12'h060;
  localparam logic [APB_AW-1:0] ADDR_FRAMES_STARTED = 12'h064;
  localparam logic [APB_AW-1:0] ADDR_SATURATED = 12'h068;
  localparam logic [APB_AW-1:0] ADDR_HALTS = 12'h080;
  localparam logic [APB_AW-1:0] ADDR_DESC = 12'h100;

  // Define table windows
  localparam logic [1:0] WINDOW_ELEM = 2'b01;
  localparam logic [1:0] WINDOW_WAVE = 2'b10;
  localparam logic [1:0] ELEM_WORDS = 2'd3;

  // Define identity and limits
  localparam logic [APB_DW-1:0] BLOCK_ID = 32'h4B44_5458;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam logic [ON_TIME_W-1:0] ON_TIME_RESET = '1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Name command and reference fields
  localparam int CMD_ABORT = 0;
  localparam int CMD_FLIP = 1;
  localparam int REF_PAGE = EVENT_W;

  localparam int COUNTER_W = $clog2(COUNTERS);

  typedef enum logic [4:0] {
    SEL_ID,
    SEL_CONFIG,
    SEL_VERSION,
    SEL_CTRL,
    SEL_CMD,
    SEL_STATUS,
    SEL_FLAGS,
    SEL_IRQ_MASK,
    SEL_HALT_EVENT,
    SEL_PAGE,
    SEL_FRAME_FIRST,
    SEL_FRAMES,
    SEL_ON_TIME,
    SEL_COMMIT,
    SEL_READBACK,
    SEL_WAVE_LEN,
    SEL_COUNTER,
    SEL_DESC,
    SEL_TABLE
  } reg_sel_e;

  typedef struct packed {
    logic                  hit;
    logic                  read_only;
    reg_sel_e              sel;
    logic [COUNTER_W-1:0]  counter;
    logic [WAVE_SEL_W-1:0] wave_len;
    logic [2:0]            desc_word;
    logic                  wave;
    logic [WAVE_SEL_W-1:0] bank;
    logic [RUN_IDX_W-1:0]  run;
    logic [ELEM_W-1:0]     entry;
    logic [1:0]            word;
  } decode_t;

  // Decode an address
  function automatic decode_t decode(input logic [APB_AW-1:0] addr);
    decode_t result;
    result           = '0;
    result.sel       = SEL_ID;
    result.hit       = 1'b1;
    result.read_only = 1'b1;
    result.bank      = addr[9:8];
    result.run       = addr[7:2];
    result.entry     = addr[9:4];
    result.word      = addr[3:2];
    if (addr[1:0] != 2'b00) begin
      result.hit = 1'b0;
    end else if (addr[11:10] == WINDOW_ELEM) begin
      result.sel       = SEL_TABLE;
      result.read_only = 1'b0;
      result.hit       = int'(addr[9:4]) < CFG.elements && addr[3:2] != ELEM_WORDS;
    end else if (addr[11:10] == WINDOW_WAVE) begin
      result.sel       = SEL_TABLE;
      result.read_only = 1'b0;
      result.wave      = 1'b1;
    end else if (addr[11:5] == ADDR_DESC[11:5]) begin
      result.sel       = SEL_DESC;
      result.read_only = 1'b0;
      result.desc_word = addr[4:2];
    end else if (addr[11:4] == ADDR_WAVE_LEN[11:4]) begin
      result.sel      = SEL_WAVE_LEN;
      result.wave_len = addr[3:2];
    end else if (addr[11:5] == ADDR_HALTS[11:5]) begin
      result.sel     = SEL_COUNTER;
      result.counter = COUNTER_W'(COUNT_HALTS + int'(addr[4:2]));
      result.hit     = int'(addr[4:2]) < HALT_CAUSES;
    end else begin
      case (addr)
        ADDR_ID:         result.sel = SEL_ID;
        ADDR_CONFIG:     result.sel = SEL_CONFIG;
        ADDR_VERSION:    result.sel = SEL_VERSION;
        ADDR_STATUS:     result.sel = SEL_STATUS;
        ADDR_HALT_EVENT: result.sel = SEL_HALT_EVENT;
        ADDR_EVENTS: begin
          result.sel     = SEL_COUNTER;
          result.counter = COUNTER_W'(COUNT_EVENTS);
        end
        ADDR_FRAMES_STARTED: begin
          result.sel     = SEL_COUNTER;
          result.counter = COUNTER_W'(COUNT_FRAMES);
        end
        ADDR_SATURATED: begin
          result.sel     = SEL_COUNTER;
          result.counter = COUNTER_W'(COUNT_SATURATED);
        end
        default: begin
          result.read_only = 1'b0;
          case (addr)
            ADDR_CTRL:        result.sel = SEL_CTRL;
            ADDR_CMD:         result.sel = SEL_CMD;
            ADDR_FLAGS:       result.sel = SEL_FLAGS;
            ADDR_IRQ_MASK:    result.sel = SEL_IRQ_MASK;
            ADDR_PAGE:        result.sel = SEL_PAGE;
            ADDR_FRAME_FIRST: result.sel = SEL_FRAME_FIRST;
            ADDR_FRAMES:      result.sel = SEL_FRAMES;
            ADDR_ON_TIME:     result.sel = SEL_ON_TIME;
            ADDR_COMMIT:      result.sel = SEL_COMMIT;
            ADDR_READBACK:    result.sel = SEL_READBACK;
            default:          result.hit = 1'b0;
          endcase
        end
      endcase
    end
    return result;
  endfunction

  // Copy the bus each cycle
  // APB holds the request from the setup phase to the end of the access, so
  // this copy equals the ports in every cycle of the access phase, and the
  // decode and the event memory ports start from flops. The copy has no reset
  // and loads every cycle, so it also holds for an access already under way
  // when a reset ends.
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
  logic [DESC_WORDS-1:0][ APB_DW-1:0] staging_q;
  logic [     FLAGS-1:0]              flags_q;
  logic [     FLAGS-1:0]              irq_mask_q;
  logic                               irq_q;
  logic                               run_q;
  logic                               run_set_q;
  logic                               abort_q;
  logic                               flip_q;
  logic [    PAGE_W-1:0]              page_q;
  logic [   EVENT_W-1:0]              frame_first_q;
  logic [  FRAMES_W-1:0]              frames_q;
  logic [ ON_TIME_W-1:0]              on_time_q;
  logic                               halt_valid_q;
  logic [   CAUSE_W-1:0]              halt_cause_q;
  logic [    PAGE_W-1:0]              halt_page_q;
  logic [   EVENT_W-1:0]              halt_index_q;
  logic [  COUNTERS-1:0][COUNT_W-1:0] count;

  // Track the access phase
  logic                               pready_q;
  logic                               hold_q;
  logic                               access_first;
  logic [    APB_DW-1:0]              rdata_q;

  assign access_first = psel && penable && !pready_q && !hold_q;

  // Place the tables
  kdb_tx_table_req_t table_req;
  kdb_tx_table_rsp_t table_rsp;

  kdb_tx_tables #(
      .CFG       (CFG),
      .req_t     (kdb_tx_table_req_t),
      .rsp_t     (kdb_tx_table_rsp_t),
      .elem_req_t(elem_req_t),
      .elem_rsp_t(elem_rsp_t)
  ) u_tables (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_i     (table_req),
      .rsp_o     (table_rsp),
      .elem_req_i(elem_req_i),
      .elem_rsp_o(elem_rsp_o),
      .wave_o    (wave_o),
      .wave_len_o(wave_len_o)
  );

  // Select the read value
  logic [APB_DW-1:0] read_value;

  always_comb begin
    read_value = '0;
    case (bus_q.decode.sel)
      SEL_ID:          read_value = BLOCK_ID;
      SEL_CONFIG: begin
        read_value[7:0]   = 8'(CFG.elements);
        read_value[13:12] = position;
        read_value[14]    = sync_master;
      end
      SEL_VERSION:     read_value[15:0] = {VERSION_MAJOR, VERSION_MINOR};
      SEL_CTRL:        read_value[0] = run_q;
      SEL_STATUS: begin
        read_value[0] = status_i.running;
        read_value[1] = status_i.armed;
        read_value[2] = status_i.delays_ready;
        read_value[3] = status_i.flip_pending;
        read_value[4] = status_i.page;
        read_value[5] = tx_active_i;
        read_value[6] = fault_i;
        read_value[7] = halt_in_i;
        read_value[8] = ready_in_i;
        read_value[9] = status_i.stopping;
      end
      SEL_FLAGS:       read_value[FLAGS-1:0] = flags_q;
      SEL_IRQ_MASK:    read_value[FLAGS-1:0] = irq_mask_q;
      SEL_HALT_EVENT: begin
        read_value[EVENT_W-1:0] = halt_index_q;
        read_value[8]           = halt_page_q;
        read_value[14:12]       = halt_cause_q;
        read_value[15]          = halt_valid_q;
      end
      SEL_PAGE:        read_value[PAGE_W-1:0] = page_q;
      SEL_FRAME_FIRST: read_value[EVENT_W-1:0] = frame_first_q;
      SEL_FRAMES:      read_value[FRAMES_W-1:0] = frames_q;
      SEL_ON_TIME:     read_value[ON_TIME_W-1:0] = on_time_q;
      SEL_WAVE_LEN:    read_value[WAVE_LEN_W-1:0] = wave_len_o[bus_q.decode.wave_len];
      SEL_COUNTER: begin
        for (int c = 0; c < COUNTERS; c++) begin
          if (int'(bus_q.decode.counter) == c) read_value = count[c];
        end
      end
      SEL_DESC:        read_value = staging_q[bus_q.decode.desc_word];
      SEL_TABLE:       read_value = table_rsp.rdata;
      default:         read_value = '0;
    endcase
  end

  // Schedule COMMIT and READBACK
  logic              ram_access;
  logic              commit;
  logic [PAGE_W-1:0] ram_page;
  logic              ram_meets_fetch;
  logic              ram_now;
  logic              commit_refused;
  logic              ram_use;
  logic              readback_q;
  logic              commit_refused_q;

  assign ram_access = bus_q.write && bus_q.strobe_ok && bus_q.decode.hit
      && (bus_q.decode.sel == SEL_COMMIT || bus_q.decode.sel == SEL_READBACK);
  assign commit = bus_q.decode.sel == SEL_COMMIT;
  assign ram_page = bus_q.wdata[REF_PAGE+:PAGE_W];
  assign ram_meets_fetch = fetch_req_i.valid && fetch_req_i.page == ram_page;
  assign ram_now = (access_first && ram_access && !ram_meets_fetch) || hold_q;
  assign commit_refused = commit && status_i.running && status_i.page == ram_page;
  assign ram_use = ram_now && !commit_refused;

  // Drive the page RAMs
  logic [CFG.pages-1:0] fetch_use;
  logic [CFG.pages-1:0] host_use;

  always_comb begin
    for (int p = 0; p < CFG.pages; p++) begin
      fetch_use[p]       = fetch_req_i.valid && int'(fetch_req_i.page) == p;
      host_use[p]        = ram_use && int'(ram_page) == p;
      ram_req_o[p]       = '0;
      ram_req_o[p].wdata = staging_q;
      if (fetch_use[p]) begin
        ram_req_o[p].ce   = 1'b1;
        ram_req_o[p].addr = fetch_req_i.index;
      end else if (host_use[p]) begin
        ram_req_o[p].ce   = 1'b1;
        ram_req_o[p].we   = commit;
        ram_req_o[p].addr = bus_q.wdata[EVENT_W-1:0];
      end
    end
  end

  // Answer the fetch
  logic              fetch_valid_q;
  logic [PAGE_W-1:0] fetch_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_page_q  <= '0;
    end else begin
      fetch_valid_q <= fetch_req_i.valid;
      if (fetch_req_i.valid) begin
        fetch_page_q <= fetch_req_i.page;
      end
    end
  end

  always_comb begin
    fetch_rsp_o       = '0;
    fetch_rsp_o.valid = fetch_valid_q;
    fetch_rsp_o.desc  = ram_rsp_i[fetch_page_q].rdata;
  end

  // Time the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q         <= 1'b0;
      hold_q           <= 1'b0;
      readback_q       <= 1'b0;
      commit_refused_q <= 1'b0;
      rdata_q          <= '0;
    end else begin
      pready_q         <= (access_first && !(ram_access && ram_meets_fetch)) || hold_q;
      hold_q           <= access_first && ram_access && ram_meets_fetch;
      readback_q       <= ram_now && !commit;
      commit_refused_q <= ram_now && commit_refused;
      if (access_first) begin
        rdata_q <= bus_q.write || !bus_q.decode.hit ? '0 : read_value;
      end
    end
  end

  // Judge the access
  logic locked;
  logic write_bad;
  logic access_bad;
  logic write_ok;

  assign locked = run_q || status_i.running;

  always_comb begin
    write_bad = !bus_q.strobe_ok || bus_q.decode.read_only;
    case (bus_q.decode.sel)
      SEL_CTRL: begin
        if (bus_q.wdata[0] && (fault_i || status_i.stopping)) write_bad = 1'b1;
      end
      SEL_CMD: begin
        if (bus_q.wdata[CMD_FLIP] && !(sync_master && run_q)) write_bad = 1'b1;
      end
      SEL_PAGE, SEL_TABLE: begin
        if (locked) write_bad = 1'b1;
      end
      SEL_COMMIT: begin
        if (commit_refused_q) write_bad = 1'b1;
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

  // Forward judged table writes
  always_comb begin
    table_req       = '0;
    table_req.write = write_ok && bus_q.decode.sel == SEL_TABLE;
    table_req.wave  = bus_q.decode.wave;
    table_req.bank  = bus_q.decode.bank;
    table_req.run   = bus_q.decode.run;
    table_req.entry = bus_q.decode.entry;
    table_req.word  = bus_q.decode.word;
    table_req.wdata = bus_q.wdata;
  end

  // Load the staging words
  logic write_desc;
  logic load_readback;

  assign write_desc    = write_ok && bus_q.decode.sel == SEL_DESC;
  assign load_readback = pready_q && readback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else if (load_readback) begin
      staging_q <= ram_rsp_i[ram_page].rdata;
    end else if (write_desc) begin
      staging_q[bus_q.decode.desc_word] <= bus_q.wdata;
    end
  end

  // Set run and commands
  logic write_ctrl;
  logic write_cmd;

  assign write_ctrl = write_ok && bus_q.decode.sel == SEL_CTRL;
  assign write_cmd  = write_ok && bus_q.decode.sel == SEL_CMD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      run_set_q <= 1'b0;
      abort_q   <= 1'b0;
      flip_q    <= 1'b0;
    end else begin
      // A host write wins over the sequencer's clear in the same cycle,
      // because its run_set still reaches an idle sequencer.
      if (write_ctrl) begin
        run_q <= bus_q.wdata[0];
      end else if (evt_i.run_clear) begin
        run_q <= 1'b0;
      end
      run_set_q <= write_ctrl && bus_q.wdata[0];
      abort_q   <= write_cmd && bus_q.wdata[CMD_ABORT];
      flip_q    <= write_cmd && bus_q.wdata[CMD_FLIP];
    end
  end

  // Keep the run settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_q        <= '0;
      frame_first_q <= '0;
      frames_q      <= '0;
      on_time_q     <= ON_TIME_RESET;
      irq_mask_q    <= '0;
    end else begin
      if (status_i.running) begin
        page_q <= status_i.page;
      end else if (write_ok && bus_q.decode.sel == SEL_PAGE) begin
        page_q <= bus_q.wdata[PAGE_W-1:0];
      end
      if (write_ok && bus_q.decode.sel == SEL_FRAME_FIRST) begin
        frame_first_q <= bus_q.wdata[EVENT_W-1:0];
      end
      if (write_ok && bus_q.decode.sel == SEL_FRAMES) begin
        frames_q <= bus_q.wdata[FRAMES_W-1:0];
      end
      if (write_ok && bus_q.decode.sel == SEL_ON_TIME) begin
        on_time_q <= bus_q.wdata[ON_TIME_W-1:0];
      end
      if (write_ok && bus_q.decode.sel == SEL_IRQ_MASK) begin
        irq_mask_q <= bus_q.wdata[FLAGS-1:0];
      end
    end
  end

  always_comb begin
    ctrl_o               = '0;
    ctrl_o.run           = run_q;
    ctrl_o.run_set       = run_set_q;
    ctrl_o.abort_request = abort_q;
    ctrl_o.flip          = flip_q;
    ctrl_o.page          = page_q;
    ctrl_o.frame_first   = frame_first_q;
    ctrl_o.frames        = frames_q;
  end

  assign on_time_o = on_time_q;

  // Set flags and irq
  logic [FLAGS-1:0] flags_clear;

  assign flags_clear = write_ok && bus_q.decode.sel == SEL_FLAGS ? bus_q.wdata[FLAGS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      flags_q <= (flags_q & ~flags_clear) | evt_i.flag;
      irq_q   <= |(flags_q & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // Record the last halt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_valid_q <= 1'b0;
      halt_cause_q <= '0;
      halt_page_q  <= '0;
      halt_index_q <= '0;
    end else if (evt_i.halt) begin
      halt_valid_q <= 1'b1;
      halt_cause_q <= evt_i.halt_cause;
      halt_page_q  <= evt_i.halt_page;
      halt_index_q <= evt_i.halt_index;
    end
  end

  // Count events up to the top
  logic [COUNTERS-1:0] count_step;

  always_comb begin
    count_step                  = '0;
    count_step[COUNT_EVENTS]    = evt_i.event_started;
    count_step[COUNT_FRAMES]    = evt_i.frame_started;
    count_step[COUNT_SATURATED] = evt_i.saturated;
    for (int c = 0; c < HALT_CAUSES; c++) begin
      if (evt_i.halt && int'(evt_i.halt_cause) == c) count_step[COUNT_HALTS+c] = 1'b1;
    end
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_count
    logic [COUNT_W-1:0] count_q;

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
  logic unused_ready;
  assign unused_pprot = ^pprot;
  assign unused_ready = status_i.ready;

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

  // Check the wait states
  a_one_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) access_first |=> pready || hold_q)
  else $error("access did not complete after one wait state");

  a_hold_one :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) hold_q |-> !pready ##1 pready)
  else $error("held access did not complete in the next cycle");

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready |=> !pready)
  else $error("pready high for two cycles");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready |-> psel && penable)
  else $error("pready outside an access phase");

  // Check the fetch spacing
  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) fetch_req_i.valid |=> !fetch_req_i.valid)
  else $error("fetches in two cycles in a row");

  // Check one access per RAM
  a_one_per_ram :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (fetch_use & host_use) == '0)
  else $error("fetch and host access on one page RAM in one cycle");

  // Check the page in use
  for (genvar p = 0; p < CFG.pages; p++) begin : g_page_check
    a_commit_free_page :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        ram_req_o[p].we |-> !(status_i.running && int'(status_i.page) == p))
    else $error("commit to the page in use while running");
  end

  // Check tables still while running
  a_table_write_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) table_req.write |-> !status_i.running)
  else $error("table write while running");

  a_tables_still :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) status_i.running |=> $stable(wave_o))
  else $error("waveform table changed while running");

  // Check counters stay at the top
  // One property covers every counter, because Verilator 5.052 mixes up the
  // sampled values of |=> and $past between the instances of a generate loop.
  logic [COUNTERS-1:0] count_full;

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) count_full[c] = count[c] == COUNT_MAX;
  end

  a_no_wrap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ($past(count_full) & ~count_full) == '0)
  else $error("a counter left its top value");

  // Check halt causes
  a_halt_cause :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) evt_i.halt |-> int'(evt_i.halt_cause) < HALT_CAUSES)
  else $error("halt cause %0d is not a halt flag", evt_i.halt_cause);

  initial begin
    assert (CFG.pages == 1 << PAGE_W && CFG.waveforms == 1 << WAVE_SEL_W && CFG.runs == 1 << RUN_IDX_W
        && CFG.elements <= 1 << ELEM_W && CFG.events == 1 << EVENT_W)
    else $error("configuration does not fit the register map");
  end
`endif

endmodule
