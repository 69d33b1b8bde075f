// Pipelined signed multiplier whose product is left as a sum and a carry vector.
module bzf_chol_mul_cs #(
  parameter int unsigned A_W      = 48,
  parameter int unsigned B_W      = 32,
  parameter int unsigned OUT_W    = 88,  // the product is sign-extended to this width
  parameter int unsigned A_COPIES = 1,   // equal copies of a, each read by a share of the b limbs
  parameter int unsigned B_COPIES = 1
) (
  input  logic                                clk_i,
  input  logic signed [A_COPIES-1:0][A_W-1:0] a_i,
  input  logic signed [B_COPIES-1:0][B_W-1:0] b_i,
  output logic        [   OUT_W-1:0]          sum_o,
  output logic        [   OUT_W-1:0]          carry_o
);

  `include "bzf_assert.svh"

  localparam int unsigned LIMB_W = 8;
  localparam int unsigned A_LIMBS = (A_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned B_LIMBS = (B_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned A_EXT_W = A_LIMBS * LIMB_W;
  localparam int unsigned B_EXT_W = B_LIMBS * LIMB_W;
  localparam int unsigned PP_W = 2 * (LIMB_W + 1);
  localparam int unsigned PARTS = A_LIMBS * B_LIMBS;

  // The low limbs are unsigned and the top limb carries the sign, so every
  // partial product is a 9 x 9 signed multiply. Limb x of a is taken from
  // every copy, and the product with limb y of b reads copy y of a in turn,
  // to share the loads of each operand bit out over its copies.
  logic signed [A_COPIES-1:0][A_EXT_W-1:0] a_ext;
  logic signed [B_COPIES-1:0][B_EXT_W-1:0] b_ext;
  logic signed [LIMB_W:0] a_limb[A_COPIES][A_LIMBS];
  logic signed [LIMB_W:0] b_limb[B_COPIES][B_LIMBS];

  always_comb begin
    for (int c = 0; c < A_COPIES; c++) begin
      a_ext[c] = A_EXT_W'($signed(a_i[c]));
      for (int x = 0; x < A_LIMBS; x++) begin
        if (x == A_LIMBS - 1) begin
          a_limb[c][x] = {a_ext[c][LIMB_W*x+LIMB_W-1], a_ext[c][LIMB_W*x+:LIMB_W]};
        end else begin
          a_limb[c][x] = {1'b0, a_ext[c][LIMB_W*x+:LIMB_W]};
        end
      end
    end
    for (int c = 0; c < B_COPIES; c++) begin
      b_ext[c] = B_EXT_W'($signed(b_i[c]));
      for (int y = 0; y < B_LIMBS; y++) begin
        if (y == B_LIMBS - 1) begin
          b_limb[c][y] = {b_ext[c][LIMB_W*y+LIMB_W-1], b_ext[c][LIMB_W*y+:LIMB_W]};
        end else begin
          b_limb[c][y] = {1'b0, b_ext[c][LIMB_W*y+:LIMB_W]};
        end
      end
    end
  end

  // STAGE 1: PARTIAL PRODUCTS
  // Each 9 x 9 product is spelled out as rows of AND gates, a carry-save
  // reduction and a parallel-prefix add. Synthesis built the multiply
  // operator with a ripple final add behind wide select trees, which missed
  // the clock. The sign of b weighs -2^sign_at, so its row is the
  // complement of a with a one added at the same weight. In the top limb of
  // b the sign sits at its own top bit, and the copies of it above are not
  // read, because each would load a row of gates.
  localparam int unsigned ROWS = LIMB_W + 2;
  localparam int unsigned B_TOP_SIGN = B_W - 1 - LIMB_W * (B_LIMBS - 1);

  function automatic logic [ROWS-1:0][PP_W-1:0] limb_rows(
      logic signed [LIMB_W:0] a, logic signed [LIMB_W:0] b, int unsigned sign_at);
    logic [ROWS-1:0][PP_W-1:0] rows;
    logic [PP_W-1:0] a_wide;
    a_wide = PP_W'(a);
    rows   = '0;
    for (int j = 0; j < LIMB_W; j++) begin
      if (j < sign_at) begin
        rows[j] = b[j] ? (a_wide << j) : '0;
      end
    end
    rows[LIMB_W]   = b[sign_at] ? (~a_wide << sign_at) : '0;
    rows[LIMB_W+1] = PP_W'(b[sign_at]) << sign_at;
    return rows;
  endfunction

  function automatic logic [PP_W-1:0] add_fast(logic [PP_W-1:0] a, logic [PP_W-1:0] b);
    logic [PP_W-1:0] carry_out;  // bit i: carry out of bits i..0
    logic [PP_W-1:0] through;  // bit i: a carry passes bits i..0
    carry_out = a & b;
    through   = a ^ b;
    for (int span = 1; span < PP_W; span = 2 * span) begin
      for (int i = PP_W - 1; i >= span; i--) begin
        carry_out[i] = carry_out[i] | (through[i] & carry_out[i-span]);
        through[i]   = through[i] & through[i-span];
      end
    end
    return a ^ b ^ {carry_out[PP_W-2:0], 1'b0};
  endfunction

  logic signed [PP_W-1:0] pp_q[A_LIMBS][B_LIMBS];

  for (genvar x = 0; x < A_LIMBS; x++) begin : g_a_limb
    for (genvar y = 0; y < B_LIMBS; y++) begin : g_b_limb
      logic [PP_W-1:0] row_sum;
      logic [PP_W-1:0] row_carry;

      bzf_chol_csa #(
          .N(ROWS),
          .W(PP_W)
      ) u_rows (
        .in_i(limb_rows(
            a_limb[y%A_COPIES][x], b_limb[x%B_COPIES][y], (y == B_LIMBS - 1) ? B_TOP_SIGN : LIMB_W
        )),
        .sum_o(row_sum),
        .carry_o(row_carry)
      );

      always_ff @(posedge clk_i) begin
        pp_q[x][y] <= add_fast(row_sum, row_carry);
      end
    end
  end

  // STAGE 2: CARRY-SAVE SUM
  // A partial product v with sign bit s is entered as {~s, v} less 2^(PP_W-1)
  // at its weight, and the sum of those constants is one more input. So no
  // sign bit is copied across the upper bits of the tree.
  function automatic logic [OUT_W-1:0] sign_constant();
    logic [OUT_W-1:0] total;
    total = '0;
    for (int x = 0; x < A_LIMBS; x++) begin
      for (int y = 0; y < B_LIMBS; y++) begin
        total = total - (OUT_W'(1) << (PP_W - 1 + LIMB_W * (x + y)));
      end
    end
    return total;
  endfunction

  logic [PARTS:0][OUT_W-1:0] part;
  logic [OUT_W-1:0] sum_d;
  logic [OUT_W-1:0] carry_d;

  always_comb begin
    for (int x = 0; x < A_LIMBS; x++) begin
      for (int y = 0; y < B_LIMBS; y++) begin
        part[x*B_LIMBS+y] = OUT_W'({!pp_q[x][y][PP_W-1], pp_q[x][y][PP_W-2:0]}) <<
            (LIMB_W * (x + y));
      end
    end
    part[PARTS] = sign_constant();
  end

  bzf_chol_csa #(
      .N(PARTS + 1),
      .W(OUT_W)
  ) u_csa (
    .in_i   (part),
    .sum_o  (sum_d),
    .carry_o(carry_d)
  );

  always_ff @(posedge clk_i) begin
    sum_o   <= sum_d;
    carry_o <= carry_d;
  end

  `BZF_ASSERT_INIT(product_fits, OUT_W >= A_W + B_W)
  `BZF_ASSERT_INIT(copies_fit,
                   A_COPIES >= 1 && A_COPIES <= B_LIMBS && B_COPIES >= 1 && B_COPIES <= A_LIMBS)

endmodule
