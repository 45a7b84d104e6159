// Layout slice coherence weighting

module kdb_layout_coherence
  import kdb_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        enable_i,
    input  kdb_line_t [KDB_CFG_LAYOUT.line_entries-1:0] line_tab_i,
    input  kdb_sum_t                                    sum_i,
    output kdb_wsum_t                                   wsum_o,
    output kdb_evt_t                                    evt_o
);

  kdb_coherence #(
      .CFG  (KDB_CFG_LAYOUT),
      .req_t(kdb_sum_t),
      .rsp_t(kdb_wsum_t)
  ) u_coherence (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (enable_i),
      .line_tab_i(line_tab_i),
      .sum_i     (sum_i),
      .wsum_o    (wsum_o),
      .evt_o     (evt_o)
  );

endmodule
