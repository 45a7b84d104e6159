// Kigoma-DBF register file

module kdb_regs
  import kdb_pkg::*;
#(
    parameter kdb_cfg_t CFG = KDB_CFG_PRODUCT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic           [         1:0] position,
    input  logic                          terminal,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic           [  APB_AW-1:0] paddr,
    input  logic           [  APB_DW-1:0] pwdata,
    input  logic           [APB_DW/8-1:0] pstrb,
    input  logic           [         2:0] pprot,
    output logic           [  APB_DW-1:0] prdata,
    output logic                          pready,
    output logic                          pslverr,
    output kdb_desc_t                     desc_o,
    output logic                          push_o,
    output logic                          flush_o,
    input  logic           [         1:0] queue_count_i,
    input  kdb_use_t                      table_use_i,
    output logic           [ RING_AW-1:0] holdoff_o,
    output kdb_tab_req_t                  tab_req_o,
    input  kdb_tab_rsp_t                  elem_rsp_i,
    input  kdb_tab_rsp_t                  interp_rsp_i,
    input  kdb_tab_rsp_t                  fir_rsp_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kdb_setup_rsp_t                setup_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kdb_evt_t                      evt_i,
    output logic                          irq_o
);

  // Register offsets
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_FLAGS = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_IRQ_MASK = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_HOLDOFF = 12'h018;
  localparam logic [APB_AW-1:0] ADDR_SETUP_CYCLES = 12'h01C;
  localparam logic [APB_AW-1:0] ADDR_LINES_DONE = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_LINES_ABORTED = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_TRIG_IGNORED = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_LINES_OUT = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_LINES_MARKED = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_LINES_DROPPED = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_VERSION = 12'h038;
  localparam logic [APB_AW-1:0] ADDR_DESC_LINE = 12'h100;
  localparam logic [APB_AW-1:0] ADDR_DESC_DEPTH = 12'h104;
  localparam logic [APB_AW-1:0] ADDR_DESC_SCALE = 12'h108;
  localparam logic [APB_AW-1:0] ADDR_DESC_FNUM = 12'h10C;
  localparam logic [APB_AW-1:0] ADDR_DESC_INV_APERTURE = 12'h110;
  localparam logic [APB_AW-1:0] ADDR_DESC_COH = 12'h114;
  localparam logic [APB_AW-1:0] ADDR_DESC_BB = 12'h118;
  localparam logic [APB_AW-1:0] ADDR_DESC_NCO_INC = 12'h11C;
  localparam logic [APB_AW-1:0] ADDR_DESC_PUSH = 12'h1A0;

  // Beam registers repeat every 32 bytes from 0x120
  localparam int BEAM_GROUP_FIRST = 'h120 >> 5;
  localparam int BEAM_WORDS = 6;
  localparam int WORD_ORIGIN_X = 0;
  localparam int WORD_ORIGIN_Z = 1;
  localparam int WORD_DIR_SIN = 2;
  localparam int WORD_DIR_COS = 3;
  localparam int WORD_T_START = 4;
  localparam int WORD_NCO_PHASE = 5;

  // Table windows
  localparam logic [1:0] PAGE_ELEM = 2'b01;
  localparam logic [1:0] PAGE_WIN = 2'b10;
  localparam logic [3:0] PAGE_COEF = 4'hC;
  localparam logic [3:0] PAGE_FIR = 4'hD;
  localparam int FIR_ENTRIES = FIR_TAPS;
  localparam logic [APB_DW-1:0] TABLE_WORD_MASK = 32'h0000_FFFF;

  // Identity and reset values
  localparam logic [APB_DW-1:0] BLOCK_ID = 32'h4B44_4246;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;
  localparam int COUNTERS = 6;
  localparam int CNT_LINES_DONE = 0;
  localparam int CNT_LINES_ABORTED = 1;
  localparam int CNT_TRIG_IGNORED = 2;
  localparam int CNT_LINES_OUT = 3;
  localparam int CNT_LINES_MARKED = 4;
  localparam int CNT_LINES_DROPPED = 5;

  // Push ranges
  localparam int FNUM_MIN = 'h0800;
  localparam int FNUM_MAX = 'h4000;
  localparam int COH_WINDOW_MIN = 4;
  localparam int COH_WINDOW_MAX = 32;
  localparam int DECIM_MIN = 2;
  localparam int DECIM_MAX = 16;
  localparam int EPS_MAX = WEIGHT_ONE;

  typedef enum logic [4:0] {
    SEL_ID,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_STATUS,
    SEL_FLAGS,
    SEL_IRQ_MASK,
    SEL_HOLDOFF,
    SEL_SETUP_CYCLES,
    SEL_COUNTER,
    SEL_VERSION,
    SEL_DESC_LINE,
    SEL_DESC_DEPTH,
    SEL_DESC_SCALE,
    SEL_DESC_FNUM,
    SEL_DESC_INV_APERTURE,
    SEL_DESC_COH,
    SEL_DESC_BB,
    SEL_DESC_NCO_INC,
    SEL_DESC_BEAM,
    SEL_DESC_PUSH,
    SEL_TABLE
  } reg_sel_e;

  typedef struct packed {
    logic              hit;
    logic              read_only;
    reg_sel_e          sel;
    logic [2:0]        counter;
    logic [BEAM_W-1:0] beam;
    logic [2:0]        beam_word;
    kdb_table_e        table_sel;
    logic [9:0]        index;
  } decode_t;

  // Address decode
  function automatic decode_t decode(input logic [APB_AW-1:0] addr);
    decode_t result;
    int      group;
    result = '0;
    result.sel = SEL_ID;
    result.hit = 1'b1;
    group = int'(addr[APB_AW-1:5]);
    if (addr[1:0] != 2'b00) begin
      result.hit = 1'b0;
    end else if (addr[11:10] == PAGE_ELEM) begin
      result.sel = SEL_TABLE;
      result.table_sel = TAB_ELEM;
      result.index = {2'b00, addr[9:2]};
      result.hit = int'(addr[9:4]) < CFG.channels;
    end else if (addr[11:10] == PAGE_WIN) begin
      result.sel = SEL_TABLE;
      result.table_sel = TAB_WIN;
      result.index = {2'b00, addr[9:2]};
    end else if (addr[11:8] == PAGE_COEF) begin
      result.sel = SEL_TABLE;
      result.table_sel = TAB_COEF;
      result.index = {4'b0000, addr[7:2]};
    end else if (addr[11:8] == PAGE_FIR) begin
      result.sel = SEL_TABLE;
      result.table_sel = TAB_FIR;
      result.index = {4'b0000, addr[7], addr[6:2]};
      result.hit = int'(addr[6:2]) < FIR_ENTRIES;
    end else if (group >= BEAM_GROUP_FIRST && group < BEAM_GROUP_FIRST + MAX_BEAMS) begin
      result.sel = SEL_DESC_BEAM;
      result.beam = BEAM_W'(group - BEAM_GROUP_FIRST);
      result.beam_word = addr[4:2];
      result.hit = int'(addr[4:2]) < BEAM_WORDS;
    end else begin
      case (addr)
        ADDR_ID: begin
          result.sel = SEL_ID;
          result.read_only = 1'b1;
        end
        ADDR_CONFIG: begin
          result.sel = SEL_CONFIG;
          result.read_only = 1'b1;
        end
        ADDR_CTRL: result.sel = SEL_CTRL;
        ADDR_STATUS: begin
          result.sel = SEL_STATUS;
          result.read_only = 1'b1;
        end
        ADDR_FLAGS: result.sel = SEL_FLAGS;
        ADDR_IRQ_MASK: result.sel = SEL_IRQ_MASK;
        ADDR_HOLDOFF: result.sel = SEL_HOLDOFF;
        ADDR_SETUP_CYCLES: begin
          result.sel = SEL_SETUP_CYCLES;
          result.read_only = 1'b1;
        end
        ADDR_LINES_DONE,
        ADDR_LINES_ABORTED,
        ADDR_TRIG_IGNORED,
        ADDR_LINES_OUT,
        ADDR_LINES_MARKED,
        ADDR_LINES_DROPPED: begin
          result.sel = SEL_COUNTER;
          result.read_only = 1'b1;
          result.counter = 3'(int'(addr[5:2]) - int'(ADDR_LINES_DONE[5:2]));
        end
        ADDR_VERSION: begin
          result.sel = SEL_VERSION;
          result.read_only = 1'b1;
        end
        ADDR_DESC_LINE: result.sel = SEL_DESC_LINE;
        ADDR_DESC_DEPTH: result.sel = SEL_DESC_DEPTH;
        ADDR_DESC_SCALE: result.sel = SEL_DESC_SCALE;
        ADDR_DESC_FNUM: result.sel = SEL_DESC_FNUM;
        ADDR_DESC_INV_APERTURE: result.sel = SEL_DESC_INV_APERTURE;
        ADDR_DESC_COH: result.sel = SEL_DESC_COH;
        ADDR_DESC_BB: result.sel = SEL_DESC_BB;
        ADDR_DESC_NCO_INC: result.sel = SEL_DESC_NCO_INC;
        ADDR_DESC_PUSH: result.sel = SEL_DESC_PUSH;
        default: result.hit = 1'b0;
      endcase
    end
    return result;
  endfunction

  // State
  kdb_desc_t                            desc_q;
  logic      [   FLAGS-1:0]             flags_q;
  logic      [   FLAGS-1:0]             irq_mask_q;
  logic      [ RING_AW-1:0]             holdoff_q;
  logic      [        15:0]             setup_cycles_q;
  logic      [COUNTERS-1:0][APB_DW-1:0] counter_q;
  logic                                 desc_ok_q;
  logic                                 irq_q;

  // Access phase, first and second cycle
  logic                                 access_first;
  logic                                 pready_q;
  logic                                 write_q;
  logic                                 strobe_ok_q;
  // The counter select is used only in the first cycle
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t                              decode_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  APB_DW-1:0]             wdata_q;
  logic      [  APB_DW-1:0]             rdata_q;

  assign access_first = psel && penable && !pready_q;

  // Read mux
  function automatic logic [APB_DW-1:0] beam_word(input kdb_beam_desc_t beam,
                                                  input logic [2:0] word);
    case (int'(word))
      WORD_ORIGIN_X: return beam.origin_x;
      WORD_ORIGIN_Z: return beam.origin_z;
      WORD_DIR_SIN: return beam.dir_sin;
      WORD_DIR_COS: return beam.dir_cos;
      WORD_T_START: return {16'h0000, beam.t_start};
      WORD_NCO_PHASE: return beam.nco_phase;
      default: return '0;
    endcase
  endfunction

  decode_t              decode_now;
  logic    [APB_DW-1:0] read_value;

  assign decode_now = decode(paddr);

  always_comb begin
    read_value = '0;
    case (decode_now.sel)
      SEL_ID: read_value = BLOCK_ID;
      SEL_CONFIG: begin
        read_value[7:0]   = 8'(CFG.channels);
        read_value[10:8]  = 3'(CFG.beams);
        read_value[13:12] = position;
        read_value[14]    = terminal;
      end
      SEL_STATUS: begin
        read_value[1:0]   = queue_count_i;
        read_value[7:4]   = table_use_i.lines;
        read_value[8]     = table_use_i.any;
        read_value[10:9]  = table_use_i.win_bank;
        read_value[12:11] = table_use_i.fir_bank;
      end
      SEL_FLAGS: read_value[FLAGS-1:0] = flags_q;
      SEL_IRQ_MASK: read_value[FLAGS-1:0] = irq_mask_q;
      SEL_HOLDOFF: read_value[RING_AW-1:0] = holdoff_q;
      SEL_SETUP_CYCLES: read_value[15:0] = setup_cycles_q;
      SEL_COUNTER: begin
        for (int i = 0; i < COUNTERS; i++) begin
          if (decode_now.counter == 3'(i)) begin
            read_value = counter_q[i];
          end
        end
      end
      SEL_VERSION: read_value[15:0] = {VERSION_MAJOR, VERSION_MINOR};
      SEL_DESC_LINE: begin
        read_value[7:0]   = desc_q.line_id;
        read_value[10:8]  = desc_q.beams;
        read_value[12]    = desc_q.ap_mode;
        read_value[13]    = desc_q.win_bank;
        read_value[14]    = desc_q.fir_bank;
        read_value[15]    = desc_q.coh_en;
        read_value[18:16] = desc_q.dax_log2g;
      end
      SEL_DESC_DEPTH: read_value[DEPTH_W-1:0] = desc_q.depth;
      SEL_DESC_SCALE: read_value = desc_q.scale;
      SEL_DESC_FNUM: read_value[15:0] = desc_q.fnum;
      SEL_DESC_INV_APERTURE: read_value = desc_q.inv_aperture;
      SEL_DESC_COH: begin
        read_value[5:0]   = desc_q.coh_window;
        read_value[31:16] = desc_q.coh_eps;
      end
      SEL_DESC_BB: begin
        read_value[4:0]   = desc_q.decim;
        read_value[11:8]  = desc_q.gain_shift;
        read_value[20:16] = desc_q.cic_shift;
      end
      SEL_DESC_NCO_INC: read_value = desc_q.nco_inc;
      SEL_DESC_BEAM: read_value = beam_word(desc_q.beam[decode_now.beam], decode_now.beam_word);
      default: read_value = '0;
    endcase
  end

  // Capture the access in its first cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      write_q     <= 1'b0;
      strobe_ok_q <= 1'b0;
      decode_q    <= '0;
      wdata_q     <= '0;
      rdata_q     <= '0;
    end else begin
      pready_q <= access_first;
      if (access_first) begin
        write_q     <= pwrite;
        strobe_ok_q <= pstrb == '1;
        decode_q    <= decode_now;
        wdata_q     <= pwdata;
        rdata_q     <= pwrite ? '0 : read_value;
      end
    end
  end

  // Judge the access in its second cycle
  logic table_held;
  logic holdoff_bad;
  logic push_bad;
  logic write_bad;
  logic access_bad;
  logic write_ok;

  always_comb begin
    case (decode_q.table_sel)
      TAB_WIN: table_held = table_use_i.win_bank[decode_q.index[WIN_IDX_W]];
      TAB_FIR: table_held = table_use_i.fir_bank[decode_q.index[5]];
      default: table_held = table_use_i.any;
    endcase
  end

  assign holdoff_bad = table_use_i.any
      || wdata_q[APB_DW-1:RING_AW] != '0
      || int'(wdata_q[RING_AW-1:0]) < HOLDOFF_MIN
      || int'(wdata_q[RING_AW-1:0]) > HOLDOFF_MAX;

  assign push_bad = !desc_ok_q || queue_count_i == 2'd2;

  always_comb begin
    write_bad = !strobe_ok_q || decode_q.read_only;
    case (decode_q.sel)
      SEL_TABLE: write_bad = write_bad || table_held;
      SEL_HOLDOFF: write_bad = write_bad || holdoff_bad;
      SEL_DESC_PUSH: write_bad = write_bad || push_bad;
      default: ;
    endcase
  end

  assign access_bad = !decode_q.hit || (write_q && write_bad);
  assign write_ok   = pready_q && write_q && !access_bad;

  // Response
  logic [APB_DW-1:0] table_rdata;

  always_comb begin
    case (decode_q.table_sel)
      TAB_ELEM: table_rdata = elem_rsp_i.rdata;
      TAB_FIR:  table_rdata = fir_rsp_i.rdata & TABLE_WORD_MASK;
      default:  table_rdata = interp_rsp_i.rdata & TABLE_WORD_MASK;
    endcase
  end

  assign pready  = pready_q;
  assign pslverr = pready_q && access_bad;

  always_comb begin
    prdata = '0;
    if (pready_q && !write_q && decode_q.hit) begin
      prdata = decode_q.sel == SEL_TABLE ? table_rdata : rdata_q;
    end
  end

  // Decode the table address a cycle early
  // APB holds paddr from the setup phase to the end of the access, so the
  // decode of the previous cycle equals the current one in every access
  // cycle, and the table read starts from a register instead of the port.
  // The register has no reset and loads every cycle, so it also holds for an
  // access that was already under way when a reset ended.
  // Only the table fields of the early decode are read
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t table_decode_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    table_decode_q <= decode_now;
  end

  // Table requests: reads in the first cycle, writes once judged
  logic table_read;

  assign table_read = access_first && !pwrite && table_decode_q.hit
      && table_decode_q.sel == SEL_TABLE;

  always_comb begin
    tab_req_o = '0;
    if (table_read) begin
      tab_req_o.valid     = 1'b1;
      tab_req_o.table_sel = table_decode_q.table_sel;
      tab_req_o.index     = table_decode_q.index;
    end else if (write_ok && decode_q.sel == SEL_TABLE) begin
      tab_req_o.valid     = 1'b1;
      tab_req_o.write     = 1'b1;
      tab_req_o.table_sel = decode_q.table_sel;
      tab_req_o.index     = decode_q.index;
      tab_req_o.wdata     = wdata_q;
    end
  end

  // Staging registers
  function automatic kdb_desc_t desc_reset();
    kdb_desc_t value;
    value            = '0;
    value.beams      = 3'd1;
    value.depth      = DEPTH_W'(DEPTH_MIN);
    value.fnum       = 16'h2000;
    value.coh_window = 6'd16;
    value.decim      = 5'd4;
    for (int b = 0; b < MAX_BEAMS; b++) begin
      value.beam[b].dir_cos = 32'h4000_0000;
    end
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= desc_reset();
    end else if (write_ok) begin
      case (decode_q.sel)
        SEL_DESC_LINE: begin
          desc_q.line_id   <= wdata_q[7:0];
          desc_q.beams     <= wdata_q[10:8];
          desc_q.ap_mode   <= wdata_q[12];
          desc_q.win_bank  <= wdata_q[13];
          desc_q.fir_bank  <= wdata_q[14];
          desc_q.coh_en    <= wdata_q[15];
          desc_q.dax_log2g <= wdata_q[18:16];
        end
        SEL_DESC_DEPTH:        desc_q.depth <= wdata_q[DEPTH_W-1:0];
        SEL_DESC_SCALE:        desc_q.scale <= wdata_q;
        SEL_DESC_FNUM:         desc_q.fnum <= wdata_q[15:0];
        SEL_DESC_INV_APERTURE: desc_q.inv_aperture <= wdata_q;
        SEL_DESC_COH: begin
          desc_q.coh_window <= wdata_q[5:0];
          desc_q.coh_eps    <= wdata_q[31:16];
        end
        SEL_DESC_BB: begin
          desc_q.decim      <= wdata_q[4:0];
          desc_q.gain_shift <= wdata_q[11:8];
          desc_q.cic_shift  <= wdata_q[20:16];
        end
        SEL_DESC_NCO_INC:      desc_q.nco_inc <= wdata_q;
        SEL_DESC_BEAM: begin
          case (int'(decode_q.beam_word))
            WORD_ORIGIN_X: desc_q.beam[decode_q.beam].origin_x <= wdata_q;
            WORD_ORIGIN_Z: desc_q.beam[decode_q.beam].origin_z <= wdata_q;
            WORD_DIR_SIN: desc_q.beam[decode_q.beam].dir_sin <= wdata_q;
            WORD_DIR_COS: desc_q.beam[decode_q.beam].dir_cos <= wdata_q;
            WORD_T_START: desc_q.beam[decode_q.beam].t_start <= wdata_q[T_START_W-1:0];
            default: desc_q.beam[decode_q.beam].nco_phase <= wdata_q;
          endcase
        end
        default:               ;
      endcase
    end
  end

  assign desc_o = desc_q;

  // Check the staged descriptor ahead of the push
  logic desc_ok;

  always_comb begin
    desc_ok = 1'b1;
    if (desc_q.beams == '0 || int'(desc_q.beams) > CFG.beams) desc_ok = 1'b0;
    if (int'(desc_q.depth) < DEPTH_MIN || int'(desc_q.depth) > DEPTH_MAX) desc_ok = 1'b0;
    if (desc_q.scale == '0) desc_ok = 1'b0;
    if (!desc_q.ap_mode && (int'(desc_q.fnum) < FNUM_MIN || int'(desc_q.fnum) > FNUM_MAX)) begin
      desc_ok = 1'b0;
    end
    if (desc_q.ap_mode && desc_q.inv_aperture == '0) desc_ok = 1'b0;
    if (int'(desc_q.coh_window) < COH_WINDOW_MIN || int'(desc_q.coh_window) > COH_WINDOW_MAX) begin
      desc_ok = 1'b0;
    end
    if (desc_q.coh_window[0]) desc_ok = 1'b0;
    if (int'(desc_q.coh_eps) > EPS_MAX) desc_ok = 1'b0;
    if (int'(desc_q.decim) < DECIM_MIN || int'(desc_q.decim) > DECIM_MAX) desc_ok = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_ok_q <= 1'b0;
    end else begin
      desc_ok_q <= desc_ok;
    end
  end

  // Push and flush
  assign push_o  = write_ok && decode_q.sel == SEL_DESC_PUSH;
  assign flush_o = write_ok && decode_q.sel == SEL_CTRL && wdata_q[0];

  // Control registers
  logic [FLAGS-1:0] flags_clear;

  assign flags_clear = write_ok && decode_q.sel == SEL_FLAGS ? wdata_q[FLAGS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q        <= '0;
      irq_mask_q     <= '0;
      holdoff_q      <= RING_AW'(HOLDOFF_RESET);
      setup_cycles_q <= '0;
      irq_q          <= 1'b0;
    end else begin
      // Set wins over a clear in the same cycle
      flags_q <= (flags_q & ~flags_clear) | evt_i.flag;
      if (write_ok && decode_q.sel == SEL_IRQ_MASK) begin
        irq_mask_q <= wdata_q[FLAGS-1:0];
      end
      if (write_ok && decode_q.sel == SEL_HOLDOFF) begin
        holdoff_q <= wdata_q[RING_AW-1:0];
      end
      if (setup_rsp_i.done) begin
        setup_cycles_q <= setup_rsp_i.cycles;
      end
      irq_q <= |(flags_q & irq_mask_q);
    end
  end

  assign holdoff_o = holdoff_q;
  assign irq_o = irq_q;

  // Saturating event counters
  logic [COUNTERS-1:0] counter_inc;

  assign counter_inc[CNT_LINES_DONE]    = evt_i.line_done;
  assign counter_inc[CNT_LINES_ABORTED] = evt_i.line_aborted;
  assign counter_inc[CNT_TRIG_IGNORED]  = evt_i.trig_ignored;
  assign counter_inc[CNT_LINES_OUT]     = evt_i.line_out;
  assign counter_inc[CNT_LINES_MARKED]  = evt_i.line_marked;
  assign counter_inc[CNT_LINES_DROPPED] = evt_i.line_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (counter_inc[i] && counter_q[i] != '1) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions use the reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // Start only on a sampled released reset, because the release edge itself
  // still holds the registers in reset; a new reset may cut the access short
  a_one_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) access_first && rst_n |=> pready || !rst_n)
  else $error("access did not complete after one wait state");

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready |=> !pready)
  else $error("pready high for two cycles");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_push_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push_o |-> queue_count_i < 2'd2)
  else $error("push into a full queue");

  a_push_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push_o |-> desc_ok_q)
  else $error("push of an invalid descriptor");

  a_table_write_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      tab_req_o.valid && tab_req_o.write |-> !table_held)
  else $error("write to a table in use");

  a_holdoff_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      int'(holdoff_q) >= HOLDOFF_MIN && int'(holdoff_q) <= HOLDOFF_MAX)
  else $error("hold-off out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
