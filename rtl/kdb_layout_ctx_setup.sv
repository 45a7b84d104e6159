// Layout slice context setup

module kdb_layout_ctx_setup
  import kdb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic           [1:0] position,
    input  kdb_setup_req_t       setup_req_i,
    output kdb_setup_rsp_t       setup_rsp_o,
    input  kdb_tab_req_t         tab_req_i,
    output kdb_tab_rsp_t         tab_rsp_o,
    output kdb_ctx_wr_t          ctx_wr_o
);

  kdb_ctx_setup #(
      .CFG(KDB_CFG_LAYOUT)
  ) u_ctx_setup (
      .clk        (clk),
      .rst_n      (rst_n),
      .position   (position),
      .setup_req_i(setup_req_i),
      .setup_rsp_o(setup_rsp_o),
      .tab_req_i  (tab_req_i),
      .tab_rsp_o  (tab_rsp_o),
      .ctx_wr_o   (ctx_wr_o)
  );

endmodule
