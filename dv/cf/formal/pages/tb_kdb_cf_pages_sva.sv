// Filter page property in simulation

module tb_kdb_cf_pages_sva
  import kdb_cf_pkg::*;
#(
    parameter int ACCESSES = 6000
);

  localparam kdb_cf_cfg_t CFG = '{capacity: 64, macro_words: 32, lanes: 2, fifo_depth: 4};
  localparam int PAGES = 2;
  localparam int USE_W = 3;
  localparam int USERS_MAX = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // APB and datapath stand-ins
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic             [  APB_AW-1:0] paddr;
  logic             [  APB_DW-1:0] pwdata;
  logic             [APB_DW/8-1:0] pstrb;
  logic             [  APB_DW-1:0] prdata;
  logic                            pready;
  logic                            pslverr;
  kdb_cf_settings_t                settings;
  kdb_cf_coef_req_t                coef_req;
  kdb_cf_coef_rsp_t                coef_rsp;
  kdb_cf_page_evt_t                ingest_page;
  kdb_cf_page_evt_t                clutter_page;
  kdb_cf_events_t                  events;
  kdb_cf_status_t                  status;
  logic                            irq;

  kdb_cf_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (3'b000),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .settings_o    (settings),
      .coef_req_i    (coef_req),
      .coef_rsp_o    (coef_rsp),
      .ingest_page_i (ingest_page),
      .clutter_page_i(clutter_page),
      .events_i      (events),
      .status_i      (status),
      .irq_o         (irq)
  );

  // Users of each page as the ingest and the clutter filter count them
  logic [PAGES-1:0][USE_W-1:0] users_q;
  logic [PAGES-1:0][      1:0] claims;
  logic [PAGES-1:0][      1:0] releases;
  logic [PAGES-1:0]            in_use;

  always_comb begin
    for (int page = 0; page < PAGES; page++) begin
      claims[page] = 2'(ingest_page.claim && ingest_page.page == 1'(page))
          + 2'(clutter_page.claim && clutter_page.page == 1'(page));
      releases[page] = 2'(ingest_page.release_page && ingest_page.page == 1'(page))
          + 2'(clutter_page.release_page && clutter_page.page == 1'(page));
      in_use[page] = users_q[page] != '0 || claims[page] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_q <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        users_q[page] <= users_q[page] + USE_W'(claims[page]) - USE_W'(releases[page]);
      end
    end
  end

  int fails = 0;

  // A page in use is never written
  for (genvar page = 0; page < PAGES; page++) begin : g_page
    a_page_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n) in_use[page] |=> $stable(
        u_dut.coef_q[page]
    ))
    else begin
      fails++;
      $error("a_page_unchanged: page %0d written while in use", page);
    end
  end

  // Reachability
  int hits[4];
  logic write_coef;
  logic coef_page;

  assign write_coef = pready && pwrite && !pslverr && paddr[11] != paddr[10] && paddr[1:0] == '0;
  assign coef_page  = paddr[11];

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_coef && !in_use[coef_page]) hits[0]++;
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && pslverr && paddr[11] != paddr[10] && in_use[coef_page])
    hits[1]++;
  c_two_users :
  cover property (@(posedge clk) disable iff (!rst_n) users_q[0] == 3'd2 || users_q[1] == 3'd2)
    hits[2]++;
  c_release_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_coef && $past(
      users_q[coef_page] != '0
  ))
    hits[3]++;

  // Claim and release pages at random, as ensembles start and finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_page  <= '0;
      clutter_page <= '0;
    end else begin
      ingest_page  <= '0;
      clutter_page <= '0;
      if ($urandom_range(0, 19) == 0) begin
        logic page;
        page = 1'($urandom);
        if (int'(users_q[page]) + int'(claims[page]) < USERS_MAX) begin
          ingest_page.claim <= 1'b1;
          ingest_page.page  <= page;
        end
      end
      if ($urandom_range(0, 24) == 0) begin
        logic page;
        page = 1'($urandom);
        if (int'(users_q[page]) > int'(releases[page]) && !(ingest_page.claim && ingest_page.page == page)) begin
          clutter_page.release_page <= 1'b1;
          clutter_page.page         <= page;
        end
      end
    end
  end

  // Column reads only of pages in use
  always_comb begin
    coef_req        = '0;
    coef_req.page   = users_q[1] != '0;
    coef_req.column = ROUND_W'(u_dut.bus_q.wdata[3:0]);
    coef_req.valid  = users_q[coef_req.page] != '0;
  end

  // One APB transfer with a setup phase and the access held until pready
  task automatic apb(input logic write, input logic [APB_AW-1:0] addr,
                     input logic [APB_DW-1:0] data);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= '1;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    int unreached;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    events  = '0;
    status  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int access = 0; access < ACCESSES; access ++) begin
      logic [APB_AW-1:0] addr;
      addr = {1'($urandom), 1'b0, 4'($urandom), 4'($urandom), 2'b00};
      addr[10] = !addr[11];
      case ($urandom_range(
          0, 9
      ))
        0: apb(1'b0, addr, '0);
        1: apb(1'b1, 12'h02C, 32'($urandom_range(0, 1)));
        default: apb(1'b1, addr, $urandom);
      endcase
      repeat ($urandom_range(0, 2)) @(posedge clk);
      if (access == ACCESSES / 2) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
      end
    end
    $display("pages: %0d accesses, %0d assertion failures", ACCESSES, fails);
    unreached = 0;
    for (int i = 0; i < $size(hits); i++) begin
      if (hits[i] == 0) begin
        unreached++;
        $error("cover %0d never reached", i);
      end
    end
    $display("pages: covers reached %0d of %0d", $size(hits) - unreached, $size(hits));
    if (fails == 0 && unreached == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
