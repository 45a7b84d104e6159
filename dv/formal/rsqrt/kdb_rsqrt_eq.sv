// Reciprocal square root with a one-bit side payload for equivalence runs

module kdb_rsqrt_eq (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        valid_i,
    input  logic [15:0] m_i,
    input  logic        side_i,
    output logic        valid_o,
    output logic [24:0] q_o,
    output logic        side_o
);

  kdb_rsqrt #(
      .side_t(logic)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_i),
      .m_i    (m_i),
      .side_i (side_i),
      .valid_o(valid_o),
      .q_o    (q_o),
      .side_o (side_o)
  );

endmodule
