// Delay engine of one lane with its request type fixed as the product sets it

module kdb_delay_engine_eq
  import kdb_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ctx_we_i,
    input  logic                           ctx_set_i,
    input  logic           [   SLOT_W-1:0] ctx_slot_i,
    input  kdb_ctx_const_t                 ctx_data_i,
    input  logic                           visit_i,
    input  logic           [   SLOT_W-1:0] visit_slot_i,
    input  logic                           visit_set_i,
    input  logic                           step_first_i,
    input  logic signed    [     E_W+1:0]  step_common_i,
    input  logic           [    IDX_W-1:0] step_n_i,
    input  logic signed    [    POS_W+1:0] pos_base_i,
    input  logic signed    [    POS_W+1:0] pos_lo_i,
    input  logic signed    [    POS_W+1:0] pos_hi_i,
    input  logic signed    [    POS_W+1:0] pos_min_i,
    input  logic signed    [    POS_W+1:0] pos_max_i,
    output kdb_tap_req_t                   req_o,
    output logic                           clamp_o
);

  // Take the request type of the product slice
  kdb_delay_engine #(
      .req_t(kdb_tap_req_t)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_we_i     (ctx_we_i),
      .ctx_set_i    (ctx_set_i),
      .ctx_slot_i   (ctx_slot_i),
      .ctx_data_i   (ctx_data_i),
      .visit_i      (visit_i),
      .visit_slot_i (visit_slot_i),
      .visit_set_i  (visit_set_i),
      .step_first_i (step_first_i),
      .step_common_i(step_common_i),
      .step_n_i     (step_n_i),
      .pos_base_i   (pos_base_i),
      .pos_lo_i     (pos_lo_i),
      .pos_hi_i     (pos_hi_i),
      .pos_min_i    (pos_min_i),
      .pos_max_i    (pos_max_i),
      .req_o        (req_o),
      .clamp_o      (clamp_o)
  );

endmodule
