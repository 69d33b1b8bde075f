// Pipelined signed multiplier built from 9 x 9 partial products.
module bzf_chol_mul
  import bzf_chol_pkg::*;
#(
  parameter  int unsigned A_W   = 48,
  parameter  int unsigned B_W   = 32,
  parameter  bit          SPLIT = 1'b1,      // final sum over two cycles, else one
  localparam int unsigned P_W   = A_W + B_W
) (
  input  logic                  clk_i,
  input  logic signed [A_W-1:0] a_i,
  input  logic signed [B_W-1:0] b_i,
  output logic signed [P_W-1:0] p_o
);

  `include "bzf_assert.svh"

  localparam int unsigned LIMB_W = 8;
  localparam int unsigned A_LIMBS = (A_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned B_LIMBS = (B_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned A_EXT_W = A_LIMBS * LIMB_W;
  localparam int unsigned B_EXT_W = B_LIMBS * LIMB_W;
  localparam int unsigned PP_W = 2 * (LIMB_W + 1);
  localparam int unsigned LOW_W = P_W / 2;  // the final sum is split here
  localparam int unsigned HIGH_W = P_W - LOW_W;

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
  localparam int unsigned PARTS = A_LIMBS * B_LIMBS;

  logic [PARTS-1:0][P_W-1:0] part;
  logic [P_W-1:0] sum_d;
  logic [P_W-1:0] carry_d;
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  always_comb begin
    for (int x = 0; x < A_LIMBS; x++) begin
      for (int y = 0; y < B_LIMBS; y++) begin
        part[x*B_LIMBS+y] = P_W'(pp_q[x][y]) << (LIMB_W * (x + y));
      end
    end
  end

  bzf_chol_csa #(
      .N(PARTS),
      .W(P_W)
  ) u_csa (
    .in_i   (part),
    .sum_o  (sum_d),
    .carry_o(carry_d)
  );

  always_ff @(posedge clk_i) begin
    sum_q   <= sum_d;
    carry_q <= carry_d;
  end

  if (SPLIT) begin : g_split
    // STAGE 3: LOW HALF
    // The final add is too wide for one cycle, so the low half and its carry
    // are registered and the high half is added a cycle later.
    logic [   LOW_W:0] low_d;
    logic [ LOW_W-1:0] low_q;
    logic              low_carry_q;
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:0] high_carry_q;

    assign low_d = {1'b0, sum_q[LOW_W-1:0]} + {1'b0, carry_q[LOW_W-1:0]};

    always_ff @(posedge clk_i) begin
      low_q        <= low_d[LOW_W-1:0];
      low_carry_q  <= low_d[LOW_W];
      high_sum_q   <= sum_q[P_W-1:LOW_W];
      high_carry_q <= carry_q[P_W-1:LOW_W];
    end

    // STAGE 4: HIGH HALF
    always_ff @(posedge clk_i) begin
      p_o <= {high_sum_q + high_carry_q + HIGH_W'(low_carry_q), low_q};
    end

  end else begin : g_whole
    // STAGE 3: WHOLE SUM
    always_ff @(posedge clk_i) begin
      p_o <= sum_q + carry_q;
    end

  end

  `BZF_ASSERT_INIT(a_width_fits, A_W >= 2)
  `BZF_ASSERT_INIT(latency_matches, CHOL_MUL_LATENCY == 4 && CHOL_MUL_SHORT_LATENCY == 3)

endmodule
