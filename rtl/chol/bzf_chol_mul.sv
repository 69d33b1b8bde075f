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
    // The final add is too wide for one cycle. The low third is added with its
    // carry registered, and the middle third is added for either carry in, so
    // stage 4 only selects it. The increment goes in as bit 0 of a half adder
    // row to keep it a plain two-input add. The high third goes through half
    // adders as well, which frees bit 0 of its carry for the carry out of the
    // lower two thirds in stage 4.
    logic [  PART_W:0] low_d;
    logic [PART_W-1:0] mid_sum;
    logic [PART_W-1:0] mid_carry;
    logic [  PART_W:0] mid_zero_d;
    logic [  PART_W:0] mid_one_d;
    logic [HIGH_W-1:0] high_sum_d;
    logic [HIGH_W-2:0] high_carry_d;
    logic [PART_W-1:0] low_q;
    logic              low_carry_q;
    logic [  PART_W:0] mid_zero_q;  // with its carry out
    logic [  PART_W:0] mid_one_q;
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:1] high_carry_q;
    logic [  PART_W:0] mid_pick;

    assign low_d        = {1'b0, sum_q[PART_W-1:0]} + {1'b0, carry_q[PART_W-1:0]};
    assign mid_sum      = sum_q[HIGH_LSB-1:MID_LSB];
    assign mid_carry    = carry_q[HIGH_LSB-1:MID_LSB];
    assign mid_zero_d   = {1'b0, mid_sum} + {1'b0, mid_carry};
    assign mid_one_d    = {1'b0, mid_sum ^ mid_carry} + {mid_sum & mid_carry, 1'b1};
    assign high_sum_d   = sum_q[P_W-1:HIGH_LSB] ^ carry_q[P_W-1:HIGH_LSB];
    assign high_carry_d = sum_q[P_W-2:HIGH_LSB] & carry_q[P_W-2:HIGH_LSB];

    always_ff @(posedge clk_i) begin
      low_q        <= low_d[PART_W-1:0];
      low_carry_q  <= low_d[PART_W];
      mid_zero_q   <= mid_zero_d;
      mid_one_q    <= mid_one_d;
      high_sum_q   <= high_sum_d;
      high_carry_q <= high_carry_d;
    end

    // STAGE 4: CARRIES INTO THE MIDDLE AND HIGH THIRDS
    assign mid_pick = low_carry_q ? mid_one_q : mid_zero_q;

    always_ff @(posedge clk_i) begin
      p_o <= {high_sum_q + {high_carry_q, mid_pick[PART_W]}, mid_pick[PART_W-1:0], low_q};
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
