// Sum of two limb products

module kdb_tx_dot_mul #(
    parameter  int IN_W        = 28,
    parameter  int LOW_W       = 14,
    parameter  int ROUND_SHIFT = 18,
    parameter  int SUM_STAGES  = 2,
    localparam int OUT_W       = 2 * IN_W + 1
) (
    input  logic                    clk,
    input  logic signed [ IN_W-1:0] a_i    [2],
    input  logic signed [ IN_W-1:0] b_i    [2],
    input  logic                    round_i,
    output logic signed [OUT_W-1:0] sum_o
);

  // Each operand splits into an unsigned low limb and a signed high limb
  localparam int HIGH_W = IN_W - LOW_W;
  localparam int VALUE_W = (LOW_W + 1 > HIGH_W) ? LOW_W + 1 : HIGH_W;
  localparam int PIECE_W = 2 * VALUE_W;
  localparam int TERMS = 2;
  localparam int LIMBS = 2;
  localparam int PIECES = TERMS * LIMBS * LIMBS;
  localparam int ROWS = PIECES + 1;
  localparam int CHUNK_W = (OUT_W + SUM_STAGES - 1) / SUM_STAGES;
  localparam int PAD_W = SUM_STAGES * CHUNK_W;

  typedef logic [OUT_W-1:0] row_t;

  logic [ROWS-1:0][OUT_W-1:0] rows;

  // Register the rounding request beside the operand copies and products
  logic round_copy;
  logic round_piece;

  always_ff @(posedge clk) begin
    round_copy  <= round_i;
    round_piece <= round_copy;
  end

  assign rows[PIECES] = round_piece ? row_t'(1) << (ROUND_SHIFT - 1) : '0;

  // Copy the limbs and multiply them, one copy per product
  // The copies carry the keep attribute, because synthesis would otherwise
  // join equal registers and load one operand register with every product.
  for (genvar term = 0; term < TERMS; term++) begin : g_term
    for (genvar a_limb = 0; a_limb < LIMBS; a_limb++) begin : g_a
      for (genvar b_limb = 0; b_limb < LIMBS; b_limb++) begin : g_b
        localparam int A_PART_W = a_limb == 0 ? LOW_W : HIGH_W;
        localparam int B_PART_W = b_limb == 0 ? LOW_W : HIGH_W;
        localparam int SHIFT = (a_limb + b_limb) * LOW_W;

        (* keep *) logic [A_PART_W-1:0] a_part;
        (* keep *) logic [B_PART_W-1:0] b_part;
        logic signed [VALUE_W-1:0] a_value;
        logic signed [VALUE_W-1:0] b_value;
        logic signed [PIECE_W-1:0] piece;

        always_ff @(posedge clk) begin
          a_part <= a_i[term][a_limb*LOW_W+:A_PART_W];
          b_part <= b_i[term][b_limb*LOW_W+:B_PART_W];
        end

        if (a_limb == 0) begin : g_a_low
          assign a_value = VALUE_W'($signed({1'b0, a_part}));
        end else begin : g_a_high
          assign a_value = VALUE_W'($signed(a_part));
        end

        if (b_limb == 0) begin : g_b_low
          assign b_value = VALUE_W'($signed({1'b0, b_part}));
        end else begin : g_b_high
          assign b_value = VALUE_W'($signed(b_part));
        end

        always_ff @(posedge clk) begin
          piece <= a_value * b_value;
        end

        assign rows[(term*LIMBS+a_limb)*LIMBS+b_limb] = row_t'(piece) << SHIFT;
      end
    end
  end

  // Reduce the rows to two with full adders, three rows into two per level
  function automatic logic [1:0][OUT_W-1:0] reduce(logic [ROWS-1:0][OUT_W-1:0] rows_in);
    logic [ROWS-1:0][OUT_W-1:0] work;
    row_t x;
    row_t y;
    row_t z;
    int count;
    int next;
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

  logic [1:0][OUT_W-1:0] tree;

  always_ff @(posedge clk) begin
    tree <= reduce(rows);
  end

  // Add the two rows in parts from the bottom, each part with the carry of
  // the one below
  logic [PAD_W-1:0] sum_row  [SUM_STAGES+1];
  logic [PAD_W-1:0] carry_row[SUM_STAGES+1];
  logic [PAD_W-1:0] result   [SUM_STAGES+1];
  logic             carry    [SUM_STAGES+1];

  assign sum_row[0]   = PAD_W'(tree[0]);
  assign carry_row[0] = PAD_W'(tree[1]);
  assign result[0]    = '0;
  assign carry[0]     = 1'b0;

  for (genvar stage = 0; stage < SUM_STAGES; stage++) begin : g_add
    localparam int LOW = stage * CHUNK_W;

    logic [CHUNK_W:0] chunk;

    assign chunk = (CHUNK_W + 1)'(sum_row[stage][LOW+:CHUNK_W])
                 + (CHUNK_W + 1)'(carry_row[stage][LOW+:CHUNK_W])
                 + (CHUNK_W + 1)'(carry[stage]);

    always_ff @(posedge clk) begin
      sum_row[stage+1]              <= sum_row[stage];
      carry_row[stage+1]            <= carry_row[stage];
      result[stage+1]               <= result[stage];
      result[stage+1][LOW+:CHUNK_W] <= chunk[CHUNK_W-1:0];
      carry[stage+1]                <= chunk[CHUNK_W];
    end
  end

  assign sum_o = OUT_W'(result[SUM_STAGES]);

`ifndef SYNTHESIS
  initial begin
    assert (LOW_W >= 2 && HIGH_W >= 2 && HIGH_W <= LOW_W + 1)
    else $error("kdb_tx_dot_mul limbs must split the operand about evenly");
    assert (SUM_STAGES >= 1 && ROUND_SHIFT >= 1 && ROUND_SHIFT < OUT_W)
    else $error("kdb_tx_dot_mul needs one add stage and a rounding bit inside the sum");
  end
`endif

endmodule
