// Filter page formal harness

module kdb_cf_pages_fv
  import kdb_cf_pkg::*;
#(
    parameter int CAPACITY    = 64,
    parameter int MACRO_WORDS = 32,
    parameter int LANES       = 2,
    parameter int FIFO_DEPTH  = 4,
    parameter int USERS_MAX   = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic             [  APB_AW-1:0] paddr,
    input logic             [  APB_DW-1:0] pwdata,
    input logic             [APB_DW/8-1:0] pstrb,
    input logic             [         2:0] pprot,
    input kdb_cf_coef_req_t                coef_req_i,
    input kdb_cf_page_evt_t                ingest_page_i,
    input kdb_cf_page_evt_t                clutter_page_i,
    input kdb_cf_events_t                  events_i,
    input kdb_cf_status_t                  status_i
);

  localparam kdb_cf_cfg_t CFG = '{
      capacity: CAPACITY,
      macro_words: MACRO_WORDS,
      lanes: LANES,
      fifo_depth: FIFO_DEPTH
  };
  localparam int PAGES = 2;
  localparam int COLUMN_W = $clog2(ROUNDS_MAX);
  localparam int USE_W = 3;

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Register file
  logic             [APB_DW-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  kdb_cf_settings_t              settings;
  kdb_cf_coef_rsp_t              coef_rsp;
  logic                          irq;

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
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .settings_o    (settings),
      .coef_req_i    (coef_req_i),
      .coef_rsp_o    (coef_rsp),
      .ingest_page_i (ingest_page_i),
      .clutter_page_i(clutter_page_i),
      .events_i      (events_i),
      .status_i      (status_i),
      .irq_o         (irq)
  );

  // APB master: a setup phase, then the access held until pready
  logic                            setup_q;
  logic                            waiting_q;
  logic [APB_AW+APB_DW+APB_DW/8:0] request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q   <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      setup_q   <= psel && !penable;
      waiting_q <= psel && penable && !pready;
    end
  end

  always_ff @(posedge clk) begin
    request_q <= {pwrite, paddr, pwdata, pstrb};
  end

  always_comb begin
    if (rst_n) begin
      assume (!penable || psel);
      assume (!(psel && penable) || setup_q || waiting_q);
      if (setup_q || waiting_q) begin
        assume (psel && penable && {pwrite, paddr, pwdata, pstrb} == request_q);
      end
    end
  end

  // Users of each page as the ingest and the clutter filter count them
  logic [PAGES-1:0][USE_W-1:0] users_q;
  logic [PAGES-1:0][      1:0] claims;
  logic [PAGES-1:0][      1:0] releases;
  logic [PAGES-1:0]            in_use;

  always_comb begin
    for (int page = 0; page < PAGES; page++) begin
      claims[page] = 2'(ingest_page_i.claim && ingest_page_i.page == 1'(page))
          + 2'(clutter_page_i.claim && clutter_page_i.page == 1'(page));
      releases[page] = 2'(ingest_page_i.release_page && ingest_page_i.page == 1'(page))
          + 2'(clutter_page_i.release_page && clutter_page_i.page == 1'(page));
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

  // A page is released only by a user, and read only while in use
  always_comb begin
    if (rst_n) begin
      for (int page = 0; page < PAGES; page++) begin
        assume (int'(releases[page]) <= int'(users_q[page]));
        assume (int'(users_q[page]) + int'(claims[page]) <= USERS_MAX);
      end
      assume (!coef_req_i.valid || users_q[coef_req_i.page] != '0);
    end
  end

  // Watch one coefficient of a free choice
  logic                watch_page_q;
  logic [COLUMN_W-1:0] watch_column_q;
  logic [COLUMN_W-1:0] watch_row_q;
  logic [  COEF_W-1:0] watched;
  logic [  COEF_W-1:0] watched_q;
  logic                watch_use_q;
  logic                past_q;

  always_ff @(posedge clk) begin
    watch_page_q   <= watch_page_q;
    watch_column_q <= watch_column_q;
    watch_row_q    <= watch_row_q;
  end

  assign watched = u_dut.coef_q[watch_page_q][watch_column_q][watch_row_q];

  always_ff @(posedge clk) begin
    past_q      <= rst_n && !init_q;
    watched_q   <= watched;
    watch_use_q <= in_use[watch_page_q];
  end

  // A page in use is never written
  always_comb begin
    if (rst_n && !init_q && past_q) begin
      a_page_unchanged : assert (!watch_use_q || watched == watched_q);
    end
  end

  // Keep the count of users equal to the register file's
  always_comb begin
    if (rst_n && !init_q) begin
      i_users0 : assert (u_dut.use_q[0] == users_q[0]);
      i_users1 : assert (u_dut.use_q[1] == users_q[1]);
    end
  end

  // Reach a write, a refused write and a page in use
  always_comb begin
    if (rst_n && !init_q) begin
      c_write : cover (past_q && !watch_use_q && watched != watched_q);
      c_refused :
      cover (pslverr && watch_use_q && u_dut.bus_q.decode.page == watch_page_q
          && u_dut.bus_q.decode.column == watch_column_q && u_dut.bus_q.decode.row == watch_row_q);
      c_two_users : cover (users_q[watch_page_q] == 3'd2);
    end
  end

  logic unused_outputs;

  assign unused_outputs = ^{prdata, settings, coef_rsp, irq};

endmodule
