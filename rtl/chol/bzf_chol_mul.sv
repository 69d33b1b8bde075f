// Pipelined signed multiplier built from 9 x 9 partial products.
module bzf_chol_mul
  import bzf_chol_pkg::*;
#(
  parameter  int unsigned A_W   = 48,
  parameter  int unsigned B_W   = 32,
  parameter  bit          SPLIT = 1'b1,      // final sum over two cycles, else one
  localparam int unsigned P_W   = A_W + B_W
) (
  input  logic                    clk_i,
  input  logic signed [  A_W-1:0] a_i,
  input  logic signed [  B_W-1:0] b_i,
  output logic        [P_W/2-1:0] low_o,  // low half of p_o, a cycle ahead
  output logic signed [  P_W-1:0] p_o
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
  localparam int unsigned CARRY_W = $clog2(A_LIMBS) + 1;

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

  // STAGE 2: ROW SUMS
  logic signed [P_W-1:0] row_d[A_LIMBS];
  logic signed [P_W-1:0] row_q[A_LIMBS];

  always_comb begin
    for (int x = 0; x < A_LIMBS; x++) begin
      row_d[x] = '0;
      for (int y = 0; y < B_LIMBS; y++) begin
        row_d[x] = row_d[x] + (P_W'(pp_q[x][y]) <<< (LIMB_W * (x + y)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_q <= row_d;
  end

  if (SPLIT) begin : g_split
    // STAGE 3: LOW HALF
    // The final sum is too wide for one cycle, so the low half and its carry
    // are registered and the high half is added a cycle later.
    logic [LOW_W+CARRY_W-1:0] low_d;
    logic [        LOW_W-1:0] low_q;
    logic [      CARRY_W-1:0] carry_q;
    logic [       HIGH_W-1:0] high_q  [A_LIMBS];
    logic [       HIGH_W-1:0] high_d;

    always_comb begin
      low_d = '0;
      for (int x = 0; x < A_LIMBS; x++) begin
        low_d = low_d + (LOW_W + CARRY_W)'(row_q[x][LOW_W-1:0]);
      end
    end

    always_ff @(posedge clk_i) begin
      low_q   <= low_d[LOW_W-1:0];
      carry_q <= low_d[LOW_W+:CARRY_W];
      for (int x = 0; x < A_LIMBS; x++) begin
        high_q[x] <= row_q[x][P_W-1:LOW_W];
      end
    end

    // STAGE 4: HIGH HALF
    always_comb begin
      high_d = HIGH_W'(carry_q);
      for (int x = 0; x < A_LIMBS; x++) begin
        high_d = high_d + high_q[x];
      end
    end

    always_ff @(posedge clk_i) begin
      p_o <= {high_d, low_q};
    end

    assign low_o = low_q;
  end else begin : g_whole
    // STAGE 3: WHOLE SUM
    logic signed [P_W-1:0] sum_d;

    always_comb begin
      sum_d = '0;
      for (int x = 0; x < A_LIMBS; x++) begin
        sum_d = sum_d + row_q[x];
      end
    end

    always_ff @(posedge clk_i) begin
      p_o <= sum_d;
    end

    assign low_o = p_o[LOW_W-1:0];
  end

  `BZF_ASSERT_INIT(a_width_fits, A_W >= 2)
  `BZF_ASSERT_INIT(latency_matches, CHOL_MUL_LATENCY == 4 && CHOL_MUL_SHORT_LATENCY == 3)

endmodule
