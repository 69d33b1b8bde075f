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

  localparam int unsigned PART_W = (P_W + 2) / 3;  // the final add is split in thirds
  localparam int unsigned MID_LSB = PART_W;
  localparam int unsigned HIGH_LSB = 2 * PART_W;
  localparam int unsigned HIGH_W = P_W - HIGH_LSB;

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
    // STAGE 3: LOW AND MIDDLE THIRDS
    // The final add is too wide for one cycle. The low and middle thirds are
    // added apart with their carries registered, and the high third goes
    // through a row of half adders, which frees bit 0 of its carry for the
    // carry out of the lower two thirds in stage 4.
    logic [  PART_W:0] low_d;
    logic [  PART_W:0] mid_d;
    logic [HIGH_W-1:0] high_sum_d;
    logic [HIGH_W-2:0] high_carry_d;
    logic [PART_W-1:0] low_q;
    logic              low_carry_q;
    logic [PART_W-1:0] mid_q;
    logic              mid_carry_q;
    logic              mid_ones_q;  // middle third passes a carry through
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:1] high_carry_q;
    logic              high_carry_in;

    assign low_d        = {1'b0, sum_q[PART_W-1:0]} + {1'b0, carry_q[PART_W-1:0]};
    assign mid_d        = {1'b0, sum_q[HIGH_LSB-1:MID_LSB]} + {1'b0, carry_q[HIGH_LSB-1:MID_LSB]};
    assign high_sum_d   = sum_q[P_W-1:HIGH_LSB] ^ carry_q[P_W-1:HIGH_LSB];
    assign high_carry_d = sum_q[P_W-2:HIGH_LSB] & carry_q[P_W-2:HIGH_LSB];

    always_ff @(posedge clk_i) begin
      low_q        <= low_d[PART_W-1:0];
      low_carry_q  <= low_d[PART_W];
      mid_q        <= mid_d[PART_W-1:0];
      mid_carry_q  <= mid_d[PART_W];
      mid_ones_q   <= &mid_d[PART_W-1:0];
      high_sum_q   <= high_sum_d;
      high_carry_q <= high_carry_d;
    end

    // STAGE 4: CARRIES INTO THE MIDDLE AND HIGH THIRDS
    assign high_carry_in = mid_carry_q || (low_carry_q && mid_ones_q);

    always_ff @(posedge clk_i) begin
      p_o <= {high_sum_q + {high_carry_q, high_carry_in}, mid_q + PART_W'(low_carry_q), low_q};
    end

  end else begin : g_whole
    // STAGE 3: WHOLE SUM
    always_ff @(posedge clk_i) begin
      p_o <= sum_q + carry_q;
    end

  end

  `BZF_ASSERT_INIT(a_width_fits, A_W >= 2 && P_W >= 6)
  `BZF_ASSERT_INIT(latency_matches, CHOL_MUL_LATENCY == 4 && CHOL_MUL_SHORT_LATENCY == 3)

endmodule
