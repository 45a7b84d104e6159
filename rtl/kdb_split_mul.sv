// Pipelined multiplier on limbs

module kdb_split_mul #(
    parameter  int A_W         = 24,
    parameter  int B_W         = 24,
    parameter  bit A_SIGNED    = 1'b1,
    parameter  bit B_SIGNED    = 1'b1,
    parameter  int STAGES      = 4,
    parameter  int LIMB_W      = 13,
    parameter  int ROUND_SHIFT = 0,
    localparam int P_W         = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  // Cut each operand into limbs of at most LIMB_W bits with their sign. Only
  // the top limb of a signed operand is signed. After the operand copies,
  // the limb products and the carry-save tree, the final add takes the
  // remaining STAGES - 3 cycles. A ROUND_SHIFT above zero adds
  // 2^(ROUND_SHIFT - 1) to the product.
  localparam int A_LIMBS = (A_W + LIMB_W - (A_SIGNED ? 3 : 2)) / (LIMB_W - 1);
  localparam int B_LIMBS = (B_W + LIMB_W - (B_SIGNED ? 3 : 2)) / (LIMB_W - 1);
  localparam int A_LOW_W = (A_W + A_LIMBS - (A_SIGNED ? 2 : 1)) / A_LIMBS;
  localparam int B_LOW_W = (B_W + B_LIMBS - (B_SIGNED ? 2 : 1)) / B_LIMBS;
  localparam int A_TOP_W = A_W - (A_LIMBS - 1) * A_LOW_W;
  localparam int B_TOP_W = B_W - (B_LIMBS - 1) * B_LOW_W;
  localparam int PIECES = A_LIMBS * B_LIMBS;
  localparam int ROWS = PIECES + 1;
  localparam int SUM_STAGES = STAGES - 3;
  localparam int CHUNK_W = (P_W + SUM_STAGES - 1) / SUM_STAGES;
  localparam int PAD_W = SUM_STAGES * CHUNK_W;

  function automatic bit a_signed_limb(int a_limb);
    return A_SIGNED && a_limb == A_LIMBS - 1;
  endfunction

  function automatic bit b_signed_limb(int b_limb);
    return B_SIGNED && b_limb == B_LIMBS - 1;
  endfunction

  // A product with a signed limb is signed, else unsigned, and either fits
  // the widths of its limbs
  function automatic int piece_width(int a_limb, int b_limb);
    return (a_limb == A_LIMBS - 1 ? A_TOP_W : A_LOW_W)
         + (b_limb == B_LIMBS - 1 ? B_TOP_W : B_LOW_W);
  endfunction

  function automatic int piece_shift(int a_limb, int b_limb);
    return a_limb * A_LOW_W + b_limb * B_LOW_W;
  endfunction

  // A signed piece enters the tree with its sign bit inverted, which adds
  // 2^(w-1) to its value, so the constant row takes that back. The rounding
  // offset rides on the same row.
  function automatic logic [P_W-1:0] constant_row();
    logic [P_W-1:0] row;
    row = '0;
    if (ROUND_SHIFT > 0) row = P_W'(1) << (ROUND_SHIFT - 1);
    for (int a_limb = 0; a_limb < A_LIMBS; a_limb++) begin
      for (int b_limb = 0; b_limb < B_LIMBS; b_limb++) begin
        if (a_signed_limb(a_limb) || b_signed_limb(b_limb)) begin
          row = row - (P_W'(1) << (piece_shift(a_limb, b_limb)
                                    + piece_width(a_limb, b_limb) - 1));
        end
      end
    end
    return row;
  endfunction

  logic [ROWS-1:0][P_W-1:0] rows;

  assign rows[PIECES] = constant_row();

  // Register one copy of both limbs for every product. The copies carry the
  // keep attribute, because synthesis would otherwise join equal registers
  // and load one operand register with every product.
  for (genvar a_limb = 0; a_limb < A_LIMBS; a_limb++) begin : g_a
    for (genvar b_limb = 0; b_limb < B_LIMBS; b_limb++) begin : g_b
      localparam bit SIGNED_A = a_signed_limb(a_limb);
      localparam bit SIGNED_B = b_signed_limb(b_limb);
      localparam int PART_A_W = (a_limb == A_LIMBS - 1) ? A_TOP_W : A_LOW_W;
      localparam int PART_B_W = (b_limb == B_LIMBS - 1) ? B_TOP_W : B_LOW_W;
      localparam int PIECE_W = piece_width(a_limb, b_limb);
      localparam int SHIFT = piece_shift(a_limb, b_limb);

      (* keep *) logic [PART_A_W-1:0] a_part;
      (* keep *) logic [PART_B_W-1:0] b_part;
      logic signed [PART_A_W:0] a_value;
      logic signed [PART_B_W:0] b_value;
      logic [PIECE_W-1:0] piece;
      logic [PIECE_W-1:0] entry;

      always_ff @(posedge clk) begin
        a_part <= a_i[a_limb*A_LOW_W+:PART_A_W];
        b_part <= b_i[b_limb*B_LOW_W+:PART_B_W];
      end

      assign a_value = $signed({SIGNED_A ? a_part[PART_A_W-1] : 1'b0, a_part});
      assign b_value = $signed({SIGNED_B ? b_part[PART_B_W-1] : 1'b0, b_part});

      // Multiply the limbs
      always_ff @(posedge clk) begin
        piece <= a_value * b_value;
      end

      // Invert the sign bit of a signed piece
      if (SIGNED_A || SIGNED_B) begin : g_signed
        assign entry = {~piece[PIECE_W-1], piece[PIECE_W-2:0]};
      end else begin : g_unsigned
        assign entry = piece;
      end

      assign rows[a_limb*B_LIMBS+b_limb] = P_W'(entry) << SHIFT;
    end
  end

  // Reduce the rows to two with full adders, three rows into two per level
  function automatic logic [1:0][P_W-1:0] reduce(logic [ROWS-1:0][P_W-1:0] rows_in);
    logic [ROWS-1:0][P_W-1:0] work;
    logic [P_W-1:0] x;
    logic [P_W-1:0] y;
    logic [P_W-1:0] z;
    int count;
    int next;
    work = rows_in;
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

  logic [1:0][P_W-1:0] tree;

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
      sum_row[stage+1]   <= sum_row[stage];
      carry_row[stage+1] <= carry_row[stage];
      result[stage+1]    <= result[stage];
      result[stage+1][LOW+:CHUNK_W] <= chunk[CHUNK_W-1:0];
      carry[stage+1]     <= chunk[CHUNK_W];
    end
  end

  assign p_o = P_W'(result[SUM_STAGES]);

endmodule
