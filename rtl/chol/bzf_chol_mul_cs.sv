// Pipelined signed multiplier whose product is left as a sum and a carry vector.
module bzf_chol_mul_cs #(
  parameter int unsigned A_W   = 48,
  parameter int unsigned B_W   = 32,
  parameter int unsigned OUT_W = 88   // the product is sign-extended to this width
) (
  input  logic                    clk_i,
  input  logic signed [  A_W-1:0] a_i,
  input  logic signed [  B_W-1:0] b_i,
  output logic        [OUT_W-1:0] sum_o,
  output logic        [OUT_W-1:0] carry_o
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
  // partial product is a 9 x 9 signed multiply.
  logic signed [A_EXT_W-1:0] a_ext;
  logic signed [B_EXT_W-1:0] b_ext;
  logic signed [LIMB_W:0] a_limb[A_LIMBS];
  logic signed [LIMB_W:0] b_limb[B_LIMBS];

  assign a_ext = A_EXT_W'(a_i);
  assign b_ext = B_EXT_W'(b_i);

  always_comb begin
    for (int x = 0; x < A_LIMBS; x++) begin
      if (x == A_LIMBS - 1) begin
        a_limb[x] = {a_ext[LIMB_W*x+LIMB_W-1], a_ext[LIMB_W*x+:LIMB_W]};
      end else begin
        a_limb[x] = {1'b0, a_ext[LIMB_W*x+:LIMB_W]};
      end
    end
    for (int y = 0; y < B_LIMBS; y++) begin
      if (y == B_LIMBS - 1) begin
        b_limb[y] = {b_ext[LIMB_W*y+LIMB_W-1], b_ext[LIMB_W*y+:LIMB_W]};
      end else begin
        b_limb[y] = {1'b0, b_ext[LIMB_W*y+:LIMB_W]};
      end
    end
  end

  // STAGE 1: PARTIAL PRODUCTS
  logic signed [PP_W-1:0] pp_q[A_LIMBS][B_LIMBS];

  always_ff @(posedge clk_i) begin
    for (int x = 0; x < A_LIMBS; x++) begin
      for (int y = 0; y < B_LIMBS; y++) begin
        pp_q[x][y] <= a_limb[x] * b_limb[y];
      end
    end
  end

  // STAGE 2: CARRY-SAVE SUM
  logic [PARTS-1:0][OUT_W-1:0] part;
  logic [OUT_W-1:0] sum_d;
  logic [OUT_W-1:0] carry_d;

  always_comb begin
    for (int x = 0; x < A_LIMBS; x++) begin
      for (int y = 0; y < B_LIMBS; y++) begin
        part[x*B_LIMBS+y] = OUT_W'(pp_q[x][y]) << (LIMB_W * (x + y));
      end
    end
  end

  bzf_chol_csa #(
      .N(PARTS),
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

endmodule
