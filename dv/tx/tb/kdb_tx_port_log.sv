// Port change log of one transmit sequencer

module kdb_tx_port_log #(
    parameter string PATH = "tx_ports.log",
    parameter real   CLOCK_NS = 2.5
) (
    input logic        clk,
    input logic        rst_n,
    input logic        hv_fault,
    input logic [ 1:0] position,
    input logic        sync_master,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [63:0] tx_p,
    input logic [63:0] tx_n,
    input logic        tx_active,
    input logic        line_trigger,
    input logic [ 7:0] line_event,
    input logic [11:0] sync_out,
    input logic [11:0] sync_in,
    input logic        ready_out,
    input logic        ready_in,
    input logic        halt_out,
    input logic        halt_in,
    input logic        irq
);

  localparam int PortsW = 172;

  int fd;
  logic [PortsW-1:0] ports;
  logic [PortsW-1:0] last_ports;
  logic logged;

  initial begin
    fd = $fopen(PATH, "w");
    logged = 1'b0;
  end

  assign ports = {tx_p, tx_n, tx_active, line_trigger, line_event, sync_out, sync_in, ready_out,
                  ready_in, halt_out, halt_in, irq, rst_n, hv_fault, position, sync_master};

  // Log each hv_fault change with its cycle and its time into that cycle in ps. A pulse that
  // rises and falls between two edges is caught by the block but never sampled above.
  always @(hv_fault) begin : log_fault
    automatic longint time_ps = longint'($realtime * 1000.0);
    automatic longint period_ps = longint'(CLOCK_NS * 1000.0);
    if (fd != 0) begin
      $fwrite(fd, "F %0d %0d %b\n", time_ps / period_ps, time_ps % period_ps, hv_fault);
    end
  end

  // Log at each rising edge the values of the cycle that it closes
  always @(posedge clk) begin : log_edge
    automatic longint cycle = longint'($realtime / CLOCK_NS) - 1;
    if (cycle >= 0) begin
      if (!logged || ports !== last_ports) begin
        $fwrite(fd, "P %0d %h %h %b %b %h %h %h %b %b %b %b %b %b %b %h %b\n", cycle, tx_p, tx_n,
                tx_active, line_trigger, line_event, sync_out, sync_in, ready_out, ready_in,
                halt_out, halt_in, irq, rst_n, hv_fault, position, sync_master);
      end
      if (psel && !penable) begin
        $fwrite(fd, "S %0d %h %b %h %h\n", cycle, paddr, pwrite, pwdata, pstrb);
      end
      if (psel && penable && pready) begin
        $fwrite(fd, "A %0d %h %b %h %h %h %b\n", cycle, paddr, pwrite, pwdata, pstrb, prdata,
                pslverr);
      end
      $fflush(fd);
      last_ports <= ports;
      logged <= 1'b1;
    end
  end

endmodule
