// Pipelined signed multiplier built from 9 x 9 partial products, ending in one add.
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

  localparam int unsigned LOW_W = P_W / 2;  // the final add is split here
  localparam int unsigned HIGH_W = P_W - LOW_W;

  // STAGES 1 AND 2: PARTIAL PRODUCTS AND THEIR CARRY-SAVE SUM
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  bzf_chol_mul_cs #(
      .A_W  (A_W),
      .B_W  (B_W),
      .OUT_W(P_W)
  ) u_parts (
    .clk_i  (clk_i),
    .a_i    (a_i),
    .b_i    (b_i),
    .sum_o  (sum_q),
    .carry_o(carry_q)
  );

  if (SPLIT) begin : g_split
    // STAGE 3: LOW HALF
    // The final add is too wide for one cycle, so the low half and its carry
    // are registered and the high half is added a cycle later. The high half
    // goes through a row of half adders here, which frees bit 0 of its carry
    // for the low carry and leaves a plain two-input add for stage 4.
    logic [   LOW_W:0] low_d;
    logic [ LOW_W-1:0] low_q;
    logic              low_carry_q;
    logic [HIGH_W-1:0] high_sum_d;
    logic [HIGH_W-2:0] high_carry_d;
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:1] high_carry_q;

    assign low_d        = {1'b0, sum_q[LOW_W-1:0]} + {1'b0, carry_q[LOW_W-1:0]};
    assign high_sum_d   = sum_q[P_W-1:LOW_W] ^ carry_q[P_W-1:LOW_W];
    assign high_carry_d = sum_q[P_W-2:LOW_W] & carry_q[P_W-2:LOW_W];

    always_ff @(posedge clk_i) begin
      low_q        <= low_d[LOW_W-1:0];
      low_carry_q  <= low_d[LOW_W];
      high_sum_q   <= high_sum_d;
      high_carry_q <= high_carry_d;
    end

    // STAGE 4: HIGH HALF
    always_ff @(posedge clk_i) begin
      p_o <= {high_sum_q + {high_carry_q, low_carry_q}, low_q};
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
