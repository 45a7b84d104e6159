// Color-flow clutter filter lane

module kdb_cf_clutter_lane
  import kdb_cf_pkg::*;
(
    input  logic                       clk,
    input  logic                       mul_valid_i,
    input  logic signed [SAMPLE_W-1:0] x_i_i,
    input  logic signed [SAMPLE_W-1:0] x_q_i,
    input  logic signed [  COEF_W-1:0] coef_i,
    input  logic                       acc_valid_i,
    input  logic                       acc_first_i,
    output logic signed [     Y_W-1:0] y_i_o,
    output logic signed [     Y_W-1:0] y_q_o
);

  localparam int ROWS = COEF_W + 1;
  localparam int LOW_W = LANE_ACC_W / 2;
  localparam int HIGH_W = LANE_ACC_W - LOW_W;
  localparam logic signed [LANE_ACC_W-1:0] ROUND = LANE_ACC_W'(1) <<< (Y_SHIFT - 1);

  typedef logic [LANE_ACC_W-1:0] acc_t;
  typedef acc_t [ROWS-1:0] rows_t;

  // Add with a carry-select high half
  // The accumulate follows the first-beat select of every lane, and as one
  // ripple chain it missed the clock.
  function automatic acc_t carry_select(acc_t a, acc_t b);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_no_carry;
    logic [HIGH_W-1:0] high_carry;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    high_no_carry = a[LANE_ACC_W-1:LOW_W] + b[LANE_ACC_W-1:LOW_W];
    high_carry = a[LANE_ACC_W-1:LOW_W] + b[LANE_ACC_W-1:LOW_W] + HIGH_W'(1);
    return {low[LOW_W] ? high_carry : high_no_carry, low[LOW_W-1:0]};
  endfunction

  // Add three values, first reducing them to a sum and a carry word
  function automatic acc_t add_three(acc_t a, acc_t b, acc_t c);
    acc_t sum_bits;
    acc_t carry_bits;
    sum_bits   = a ^ b ^ c;
    carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return carry_select(sum_bits, carry_bits);
  endfunction

  // Form the partial products of x·coef at the accumulator width
  // The top coefficient bit weighs −2^15, so its row holds ~x and the last
  // row adds the one that completes the negation.
  function automatic rows_t partial_products(logic signed [SAMPLE_W-1:0] x,
                                             logic signed [COEF_W-1:0] coef);
    acc_t  x_wide;
    rows_t rows;
    x_wide = LANE_ACC_W'(x);
    for (int row = 0; row < COEF_W - 1; row++) begin
      rows[row] = coef[row] ? x_wide << row : '0;
    end
    rows[COEF_W-1] = coef[COEF_W-1] ? ~x_wide << (COEF_W - 1) : '0;
    rows[COEF_W]   = acc_t'(coef[COEF_W-1]) << (COEF_W - 1);
    return rows;
  endfunction

  // Reduce the rows to a sum and a carry word with full adders
  function automatic logic [1:0][LANE_ACC_W-1:0] reduce(rows_t rows_in);
    rows_t work;
    acc_t  x;
    acc_t  y;
    acc_t  z;
    int    count;
    int    next;
    work  = rows_in;
    count = ROWS;
    for (int level = 0; level < ROWS; level++) begin
      if (count > 2) begin
        next = 0;
        for (int first = 0; first + 2 < ROWS; first += 3) begin
          if (first + 2 < count) begin
            x = work[first];
            y = work[first+1];
            z = work[first+2];
            work[next] = x ^ y ^ z;
            work[next+1] = ((x & y) | (x & z) | (y & z)) << 1;
            next += 2;
          end
        end
        for (int rest = 0; rest < 2; rest++) begin
          if (3 * (count / 3) + rest < count) begin
            work[next] = work[3*(count/3)+rest];
            next += 1;
          end
        end
        count = next;
      end
    end
    return work[1:0];
  endfunction

  // Multiply the beat by the coefficient, leaving the product in two words
  // A full 16 by 16 product with its final add missed the clock, so the
  // partial products are reduced to two words here and the accumulate adds
  // both. Each word spans the accumulator width, so their sum carries the
  // product's sign.
  logic [1:0][LANE_ACC_W-1:0] product_i_q;
  logic [1:0][LANE_ACC_W-1:0] product_q_q;

  always_ff @(posedge clk) begin
    if (mul_valid_i) begin
      product_i_q <= reduce(partial_products(x_i_i, coef_i));
      product_q_q <= reduce(partial_products(x_q_i, coef_i));
    end
  end

  // Accumulate from the rounding offset, so the result is a plain shift
  logic signed [LANE_ACC_W-1:0] acc_i_q;
  logic signed [LANE_ACC_W-1:0] acc_q_q;
  logic signed [LANE_ACC_W-1:0] sum_i;
  logic signed [LANE_ACC_W-1:0] sum_q;

  assign sum_i = add_three(acc_first_i ? ROUND : acc_i_q, product_i_q[0], product_i_q[1]);
  assign sum_q = add_three(acc_first_i ? ROUND : acc_q_q, product_q_q[0], product_q_q[1]);

  always_ff @(posedge clk) begin
    if (acc_valid_i) begin
      acc_i_q <= sum_i;
      acc_q_q <= sum_q;
    end
  end

  assign y_i_o = sum_i[LANE_ACC_W-1:Y_SHIFT];
  assign y_q_o = sum_q[LANE_ACC_W-1:Y_SHIFT];

endmodule
