// Single-port RAM wrapper

module kdb_ram_sp #(
    parameter int WORDS = 128,
    parameter int WIDTH = 56,
    localparam int AW = $clog2(WORDS)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef KDB_MACROS
  if (WORDS == 128 && WIDTH <= 64) begin : g_bank_macro
    logic [63:0] rd_full;

    fakeram7_128x64 u_macro (
        .clk   (clk),
        .ce_in (ce),
        .we_in (we),
        .addr_in(addr),
        .wd_in ({{(64 - WIDTH) {1'b0}}, wdata}),
        .rd_out(rd_full)
    );

    assign rdata = rd_full[WIDTH-1:0];
  end else if (WORDS == 2048 && WIDTH <= 39) begin : g_fifo_macro
    logic [38:0] rd_full;

    fakeram7_2048x39 u_macro (
        .clk   (clk),
        .ce_in (ce),
        .we_in (we),
        .addr_in(addr),
        .wd_in ({{(39 - WIDTH) {1'b0}}, wdata}),
        .rd_out(rd_full)
    );

    assign rdata = rd_full[WIDTH-1:0];
  end else begin : g_flops
`endif

    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] read_word;

    // Compare the address with every word when the depth is not a power of
    // two, so an address past the last word reads zero instead of unknown
    if (WORDS == (1 << AW)) begin : g_read_full
      assign read_word = mem[addr];
    end else begin : g_read_part
      always_comb begin
        read_word = '0;
        for (int word = 0; word < WORDS; word++) begin
          if (addr == AW'(word)) begin
            read_word = mem[word];
          end
        end
      end
    end

    // Read-first single port
    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= read_word;
      end
    end

`ifdef KDB_MACROS
  end
`endif

`ifndef SYNTHESIS
  // Non-power-of-two depths leave addresses above the last word unmapped
  if (WORDS != (1 << AW)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk) ce |-> addr < AW'(WORDS))
    else $error("RAM address out of range");
  end
`endif

endmodule
