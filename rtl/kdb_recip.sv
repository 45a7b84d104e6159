// Output index reciprocal

module kdb_recip
  import kdb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               valid_i,
    input  logic [  IDX_W-1:0] n_i,
    output logic               valid_o,
    output logic [  IDX_W-1:0] n_o,
    output logic [RECIP_W-1:0] recip_o
);

  // Radix-16 long division of 2^32 - 1, one digit per stage
  localparam int RADIX_BITS = 4;
  localparam int DIGITS = RECIP_W / RADIX_BITS;
  localparam int MULTIPLES = (1 << RADIX_BITS) - 1;
  localparam int REM_W = IDX_W + RADIX_BITS;

  typedef logic [REM_W-1:0] rem_t;

  logic               stage_valid   [DIGITS+1];
  logic [  IDX_W-1:0] stage_n       [DIGITS+1];
  rem_t [MULTIPLES:1] stage_multiple[DIGITS+1];
  rem_t               stage_rem     [DIGITS+1];
  logic [RECIP_W-1:0] stage_quotient[DIGITS+1];

  // Load the divisor and its multiples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      stage_n[0]        <= n_i;
      stage_rem[0]      <= '0;
      stage_quotient[0] <= '0;
      for (int k = 1; k <= MULTIPLES; k++) begin
        stage_multiple[0][k] <= rem_t'(k * n_i);
      end
    end
  end

  // Find one quotient digit per stage
  for (genvar d = 0; d < DIGITS; d++) begin : g_digit
    rem_t                  partial;
    logic [RADIX_BITS-1:0] digit;
    rem_t                  rem_next;
    rem_t [   MULTIPLES:0] trial;
    logic [   MULTIPLES:1] fits;

    // Bring down four ones of the dividend
    assign partial  = {stage_rem[d][REM_W-RADIX_BITS-1:0], {RADIX_BITS{1'b1}}};

    assign trial[0] = partial;
    for (genvar k = 1; k <= MULTIPLES; k++) begin : g_trial
      logic [REM_W:0] difference;
      assign difference = {1'b0, partial} - {1'b0, stage_multiple[d][k]};
      assign fits[k]    = !difference[REM_W];
      assign trial[k]   = difference[REM_W-1:0];
    end

    // Take the largest multiple that fits
    always_comb begin
      digit    = '0;
      rem_next = trial[0];
      for (int k = 1; k <= MULTIPLES; k++) begin
        if (fits[k]) begin
          digit    = RADIX_BITS'(k);
          rem_next = trial[k];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[d+1] <= 1'b0;
      end else begin
        stage_valid[d+1] <= stage_valid[d];
      end
    end

    always_ff @(posedge clk) begin
      stage_n[d+1]        <= stage_n[d];
      stage_multiple[d+1] <= stage_multiple[d];
      stage_rem[d+1]      <= rem_next;
      stage_quotient[d+1] <= {stage_quotient[d][RECIP_W-RADIX_BITS-1:0], digit};
    end
  end

  // Define r(0) as zero
  assign valid_o = stage_valid[DIGITS];
  assign n_o     = stage_n[DIGITS];
  assign recip_o = (stage_n[DIGITS] == '0) ? '0 : stage_quotient[DIGITS];

`ifndef SYNTHESIS
  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[DIGITS] && stage_n[DIGITS] != '0 |-> stage_rem[DIGITS] < REM_W'(stage_n[DIGITS]))
  else $error("reciprocal remainder not below the divisor");
`endif

endmodule
