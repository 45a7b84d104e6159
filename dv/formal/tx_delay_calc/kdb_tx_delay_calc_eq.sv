// Delay calculator with qualified outputs

module kdb_tx_delay_calc_eq
  import kdb_tx_pkg::*;
#(
    parameter kdb_tx_cfg_t CFG = KDB_TX_CFG
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic             [POSITION_W-1:0] position,
    input  kdb_tx_calc_req_t                  req_i,
    output kdb_tx_calc_rsp_t                  rsp_o,
    output kdb_tx_elem_req_t                  elem_req_o,
    input  kdb_tx_elem_rsp_t                  elem_rsp_i,
    output kdb_tx_delay_wr_t                  delay_wr_o,
    output kdb_tx_evt_t                       evt_o
);

  kdb_tx_delay_wr_t delay_wr;

  kdb_tx_delay_calc #(
      .CFG       (CFG),
      .req_t     (kdb_tx_calc_req_t),
      .rsp_t     (kdb_tx_calc_rsp_t),
      .elem_req_t(kdb_tx_elem_req_t),
      .elem_rsp_t(kdb_tx_elem_rsp_t),
      .wr_t      (kdb_tx_delay_wr_t),
      .evt_t     (kdb_tx_evt_t)
  ) u_calc (
      .clk       (clk),
      .rst_n     (rst_n),
      .position  (position),
      .req_i     (req_i),
      .rsp_o     (rsp_o),
      .elem_req_o(elem_req_o),
      .elem_rsp_i(elem_rsp_i),
      .delay_wr_o(delay_wr),
      .evt_o     (evt_o)
  );

  // Zero the write fields while the write is not valid
  // The fire unit takes the index, enable and delay only with the valid bit.
  // The element read index is passed unchanged, because the element table
  // registers it whether or not the read is valid, and the response and
  // event outputs have no valid bit of their own.
  always_comb begin
    delay_wr_o = '0;
    delay_wr_o.valid = delay_wr.valid;
    if (delay_wr.valid) begin
      delay_wr_o.index  = delay_wr.index;
      delay_wr_o.enable = delay_wr.enable;
      delay_wr_o.delay  = delay_wr.delay;
    end
  end

endmodule
