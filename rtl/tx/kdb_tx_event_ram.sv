// Event page RAM wrapper

module kdb_tx_event_ram #(
    parameter int WORDS = 256,
    parameter int WIDTH = 256,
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
  if (WORDS == 256 && WIDTH == 256) begin : g_macro
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_flops
`endif

    logic [WIDTH-1:0] mem[WORDS];

    // Read-first single port
    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end

`ifdef KDB_MACROS
  end
`endif

`ifndef SYNTHESIS
  initial assert (WORDS == (1 << AW))
  else $error("event page depth must be a power of two");
`endif

endmodule
