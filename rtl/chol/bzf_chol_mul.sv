// Pipelined signed multiplier built from 9 x 9 partial products, ending in one add.
module bzf_chol_mul
  import bzf_chol_pkg::*;
#(
  parameter  int unsigned A_W      = 48,
  parameter  int unsigned B_W      = 32,
  parameter  bit          SPLIT    = 1'b1,      // final sum over two cycles, else one
  parameter  int unsigned A_COPIES = 1,         // equal copies of each operand, see bzf_chol_mul_cs
  parameter  int unsigned B_COPIES = 1,
  localparam int unsigned P_W      = A_W + B_W
) (
  input  logic                                clk_i,
  input  logic signed [A_COPIES-1:0][A_W-1:0] a_i,
  input  logic signed [B_COPIES-1:0][B_W-1:0] b_i,
  output logic signed [     P_W-1:0]          p_o
);

  `include "bzf_assert.svh"

  localparam int unsigned PART_W = (P_W + 2) / 3;  // the final add is split in thirds
  localparam int unsigned MID_LSB = PART_W;
  localparam int unsigned HIGH_LSB = 2 * PART_W;
  localparam int unsigned HIGH_W = P_W - HIGH_LSB;

  // Parallel-prefix add of depth log2 P_W. Synthesis left the plain adds
  // of this module as ripple chains that missed the clock, so the carries
  // are spelled out here. Narrower adds pass zero-extended operands.
  function automatic logic [P_W-1:0] add_fast(logic [P_W-1:0] a, logic [P_W-1:0] b, logic carry_in);
    logic [P_W-1:0] carry_out;  // bit i: carry out of bits i..0
    logic [P_W-1:0] through;  // bit i: a carry passes bits i..0
    carry_out = (a & b) | ((a ^ b) & {{(P_W - 1) {1'b0}}, carry_in});
    through   = a ^ b;
    for (int span = 1; span < P_W; span = 2 * span) begin
      for (int i = P_W - 1; i >= span; i--) begin
        carry_out[i] = carry_out[i] | (through[i] & carry_out[i-span]);
        through[i]   = through[i] & through[i-span];
      end
    end
    return a ^ b ^ {carry_out[P_W-2:0], carry_in};
  endfunction

  // STAGES 1 AND 2: PARTIAL PRODUCTS AND THEIR CARRY-SAVE SUM
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  bzf_chol_mul_cs #(
      .A_W     (A_W),
      .B_W     (B_W),
      .OUT_W   (P_W),
      .A_COPIES(A_COPIES),
      .B_COPIES(B_COPIES)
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
    // stage 4 only selects it. The high third goes through half adders, which
    // frees bit 0 of its carry for the carry out of the lower two thirds in
    // stage 4. That carry out is known here already, from the carries of the
    // three adds, so it is registered as the select of the high third.
    logic [  PART_W:0] low_d;
    logic [PART_W-1:0] mid_sum;
    logic [PART_W-1:0] mid_carry;
    logic [  PART_W:0] mid_zero_d;
    logic [  PART_W:0] mid_one_d;
    logic [HIGH_W-1:0] high_sum_d;
    logic [HIGH_W-2:0] high_carry_d;
    logic [PART_W-1:0] low_q;
    logic [PART_W-1:0] mid_zero_q;
    logic [PART_W-1:0] mid_one_q;
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:1] high_carry_q;
    logic              high_in_q;  // carry out of the lower two thirds
    logic [PART_W-1:0] mid_pick;
    // Two copies of the low carry, kept apart in synthesis, each selecting
    // half of the middle third.
    (* keep *)logic [       1:0] low_carry_q;

    assign low_d = (PART_W + 1)'(add_fast(
        P_W'(sum_q[PART_W-1:0]), P_W'(carry_q[PART_W-1:0]), 1'b0
    ));
    assign mid_sum = sum_q[HIGH_LSB-1:MID_LSB];
    assign mid_carry = carry_q[HIGH_LSB-1:MID_LSB];
    assign mid_zero_d = (PART_W + 1)'(add_fast(P_W'(mid_sum), P_W'(mid_carry), 1'b0));
    assign mid_one_d = (PART_W + 1)'(add_fast(P_W'(mid_sum), P_W'(mid_carry), 1'b1));
    assign high_sum_d = sum_q[P_W-1:HIGH_LSB] ^ carry_q[P_W-1:HIGH_LSB];
    assign high_carry_d = sum_q[P_W-2:HIGH_LSB] & carry_q[P_W-2:HIGH_LSB];

    always_ff @(posedge clk_i) begin
      low_q        <= low_d[PART_W-1:0];
      low_carry_q  <= {2{low_d[PART_W]}};
      mid_zero_q   <= mid_zero_d[PART_W-1:0];
      mid_one_q    <= mid_one_d[PART_W-1:0];
      high_sum_q   <= high_sum_d;
      high_carry_q <= high_carry_d;
      high_in_q    <= mid_zero_d[PART_W] || (low_d[PART_W] && mid_one_d[PART_W]);
    end

    // STAGE 4: CARRIES INTO THE MIDDLE AND HIGH THIRDS
    // The high third is added for either carry in as well, so that the
    // carry out of the middle third only selects it.
    logic [HIGH_W-1:0] high_zero;
    logic [HIGH_W-1:0] high_one;

    always_comb begin
      for (int b = 0; b < PART_W; b++) begin
        mid_pick[b] = low_carry_q[2*b/PART_W] ? mid_one_q[b] : mid_zero_q[b];
      end
    end


    assign high_zero = HIGH_W'(add_fast(P_W'(high_sum_q), P_W'({high_carry_q, 1'b0}), 1'b0));
    assign high_one  = HIGH_W'(add_fast(P_W'(high_sum_q), P_W'({high_carry_q, 1'b0}), 1'b1));

    always_ff @(posedge clk_i) begin
      p_o <= {high_in_q ? high_one : high_zero, mid_pick, low_q};
    end

  end else begin : g_whole
    // STAGE 3: WHOLE SUM
    always_ff @(posedge clk_i) begin
      p_o <= add_fast(sum_q, carry_q, 1'b0);
    end

  end

  `BZF_ASSERT_INIT(a_width_fits, A_W >= 2 && P_W >= 6)
  `BZF_ASSERT_INIT(latency_matches, CHOL_MUL_LATENCY == 4 && CHOL_MUL_SHORT_LATENCY == 3)

endmodule
