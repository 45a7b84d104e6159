// Color-flow ensemble memory

module kdb_cf_ens_mem
  import kdb_cf_pkg::*;
#(
    parameter kdb_cf_cfg_t CFG = KDB_CF_CFG,
    parameter type wr_t = kdb_cf_wr_req_t,
    parameter type rd_req_t = kdb_cf_rd_req_t,
    parameter type rd_rsp_t = kdb_cf_rd_rsp_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  wr_t     wr_i,
    input  rd_req_t rd_i,
    output rd_rsp_t rd_o
);

  localparam int MACROS = CFG.capacity / CFG.macro_words;
  localparam int WORD_W = $clog2(CFG.macro_words);
  localparam int SELECT_W = MACROS > 1 ? $clog2(MACROS) : 1;

  if (CFG.capacity % CFG.macro_words != 0 || CFG.capacity > (1 << ADDR_W)) begin : g_bad_split
    $error("capacity must be a whole number of macros within the address");
  end

  // Split each address into macro and word
  logic [SELECT_W-1:0] wr_select;
  logic [SELECT_W-1:0] rd_select;

  if (MACROS > 1) begin : g_select
    assign wr_select = wr_i.addr[WORD_W+:SELECT_W];
    assign rd_select = rd_i.addr[WORD_W+:SELECT_W];
  end else begin : g_one_macro
    assign wr_select = '0;
    assign rd_select = '0;
  end

  // Enable each macro only for the request that addresses it
  logic [BUFFERS-1:0][MACROS-1:0][BEAT_W-1:0] macro_data;

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      logic              wr_hit;
      logic              rd_hit;
      logic [WORD_W-1:0] word;

      assign wr_hit = wr_i.we && wr_i.buffer == 1'(buffer) && wr_select == SELECT_W'(macro);
      assign rd_hit = rd_i.re && rd_i.buffer == 1'(buffer) && rd_select == SELECT_W'(macro);
      assign word   = wr_hit ? wr_i.addr[WORD_W-1:0] : rd_i.addr[WORD_W-1:0];

      kdb_ram_sp #(
          .WORDS(CFG.macro_words),
          .WIDTH(BEAT_W)
      ) u_ram (
          .clk  (clk),
          .ce   (wr_hit || rd_hit),
          .we   (wr_hit),
          .addr (word),
          .wdata(wr_i.data),
          .rdata(macro_data[buffer][macro])
      );
    end
  end

  // Remember which macro answers, then register its word after the select
  logic                rd_valid_q;
  logic                rd_buffer_q;
  logic [SELECT_W-1:0] rd_select_q;
  logic                rsp_valid_q;
  logic [  BEAT_W-1:0] rsp_data_q;
  logic [  BEAT_W-1:0] selected;

  if (MACROS > 1) begin : g_pick
    assign selected = macro_data[rd_buffer_q][rd_select_q];
  end else begin : g_pick_one
    assign selected = macro_data[rd_buffer_q][0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= rd_i.re;
      rsp_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_i.re) begin
      rd_buffer_q <= rd_i.buffer;
      rd_select_q <= rd_select;
    end
    if (rd_valid_q) begin
      rsp_data_q <= selected;
    end
  end

  always_comb begin
    rd_o       = '0;
    rd_o.valid = rsp_valid_q;
    rd_o.data  = rsp_data_q;
  end

`ifndef SYNTHESIS
  a_buffer_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !(wr_i.we && rd_i.re && wr_i.buffer == rd_i.buffer))
  else $error("writer and reader address the same buffer in one cycle");

  a_write_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wr_i.we |-> 32'(wr_i.addr) < CFG.capacity)
  else $error("write address past the buffer");

  a_read_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_i.re |-> 32'(rd_i.addr) < CFG.capacity)
  else $error("read address past the buffer");

`endif

endmodule
