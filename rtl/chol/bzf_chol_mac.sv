// Eight complex multiply lanes and a pipelined adder tree, subtracted from a start value.
module bzf_chol_mac
  import bzf_chol_pkg::*;
#(
  parameter int unsigned LANES = 8,
  parameter int unsigned A_W = 48,
  parameter int unsigned B_W = 32,
  parameter int unsigned SUM_W = 88,
  parameter int unsigned INFO_W = 16
) (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input logic in_first_i,
  input logic in_last_i,
  input logic [INFO_W-1:0] in_info_i,
  input logic signed [LANES-1:0][A_W-1:0] a_re_i,
  input logic signed [LANES-1:0][A_W-1:0] a_im_i,
  input logic signed [LANES-1:0][B_W-1:0] b_re_i,
  input logic signed [LANES-1:0][B_W-1:0] b_im_i,
  output logic [INFO_W-1:0] ahead_info_o,  // two stages before the lookahead
  output logic look_valid_o,  // first chunk enters the accumulator next
  output logic [INFO_W-1:0] look_info_o,
  input logic signed [SUM_W-1:0] init_re_i,
  input logic signed [SUM_W-1:0] init_im_i,
  output logic out_valid_o,
  output logic [INFO_W-1:0] out_info_o,
  output logic signed [SUM_W-1:0] out_re_o,
  output logic signed [SUM_W-1:0] out_im_o,
  output logic busy_o
);

  `include "bzf_assert.svh"

  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned LOW_W = P_W / 2;  // split of every sum, as in bzf_chol_mul
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned P_HIGH_W = P_W - LOW_W;
  localparam int unsigned LOW_LATENCY = CHOL_MUL_LATENCY - 1;
  localparam int unsigned TREE_LEVELS = 2;
  localparam int unsigned CARRY_W = 2;
  localparam int unsigned DEPTH = 1 + LOW_LATENCY + TREE_LEVELS;  // before the accumulator

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [INFO_W-1:0] info;
  } ctrl_t;

  // Low half of a value whose high half follows a cycle later
  typedef struct packed {
    logic [LOW_W-1:0]   low;
    logic [CARRY_W-1:0] carry;  // carry out of the low half, into the high half
  } low_t;

  // CONTROL PIPELINE
  ctrl_t ctrl_q[DEPTH+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s <= DEPTH; s++) begin
        ctrl_q[s] <= '0;
      end
    end else begin
      ctrl_q[0] <= '{valid: in_valid_i, first: in_first_i, last: in_last_i, info: in_info_i};
      for (int s = 1; s <= DEPTH; s++) begin
        ctrl_q[s] <= ctrl_q[s-1];
      end
    end
  end

  // OPERAND REGISTERS
  logic signed [A_W-1:0] a_re_q[LANES];
  logic signed [A_W-1:0] a_im_q[LANES];
  logic signed [B_W-1:0] b_re_q[LANES];
  logic signed [B_W-1:0] b_im_q[LANES];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      a_re_q[l] <= a_re_i[l];
      a_im_q[l] <= a_im_i[l];
      b_re_q[l] <= b_re_i[l];
      b_im_q[l] <= b_im_i[l];
    end
  end

  // LANE MULTIPLIERS
  // Each product comes as its low half and, a cycle later, the whole value.
  // Only the high half of the whole value is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  P_W-1:0] p_rr  [LANES];
  logic signed [  P_W-1:0] p_ii  [LANES];
  logic signed [  P_W-1:0] p_ri  [LANES];
  logic signed [  P_W-1:0] p_ir  [LANES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [LOW_W-1:0] low_rr[LANES];
  logic        [LOW_W-1:0] low_ii[LANES];
  logic        [LOW_W-1:0] low_ri[LANES];
  logic        [LOW_W-1:0] low_ir[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_rr (
      .clk_i(clk_i),
      .a_i  (a_re_q[l]),
      .b_i  (b_re_q[l]),
      .low_o(low_rr[l]),
      .p_o  (p_rr[l])
    );

    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_ii (
      .clk_i(clk_i),
      .a_i  (a_im_q[l]),
      .b_i  (b_im_q[l]),
      .low_o(low_ii[l]),
      .p_o  (p_ii[l])
    );

    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_ri (
      .clk_i(clk_i),
      .a_i  (a_re_q[l]),
      .b_i  (b_im_q[l]),
      .low_o(low_ri[l]),
      .p_o  (p_ri[l])
    );

    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_ir (
      .clk_i(clk_i),
      .a_i  (a_im_q[l]),
      .b_i  (b_re_q[l]),
      .low_o(low_ir[l]),
      .p_o  (p_ir[l])
    );
  end

  // COMPLEX COMBINE AND ADDER TREE
  // Every add is split at LOW_W. The low halves run a cycle ahead and pass
  // their carries to the high halves, so no add is wider than HIGH_W + 2.
  // The first level combines two lanes and the second sums the four pairs.
  localparam int unsigned PAIRS = LANES / 2;

  low_t              pair_low_re_q [PAIRS];
  low_t              pair_low_im_q [PAIRS];
  logic [HIGH_W-1:0] pair_high_re_q[PAIRS];
  logic [HIGH_W-1:0] pair_high_im_q[PAIRS];
  low_t              sum_low_re_q;
  low_t              sum_low_im_q;
  logic [HIGH_W-1:0] sum_high_re_q;
  logic [HIGH_W-1:0] sum_high_im_q;

  function automatic low_t add_low(logic [LOW_W-1:0] a, logic [LOW_W-1:0] b, logic [LOW_W-1:0] c,
                                   logic [LOW_W-1:0] d, logic [CARRY_W-1:0] carry_in);
    logic [LOW_W+CARRY_W-1:0] sum;
    sum = (LOW_W + CARRY_W)'(a) + (LOW_W + CARRY_W)'(b) + (LOW_W + CARRY_W)'(c) +
          (LOW_W + CARRY_W)'(d) + (LOW_W + CARRY_W)'(carry_in);
    return '{low: sum[LOW_W-1:0], carry: sum[LOW_W+:CARRY_W]};
  endfunction

  function automatic logic [HIGH_W-1:0] product_high(logic signed [P_HIGH_W-1:0] high);
    return HIGH_W'(high);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < PAIRS; n++) begin
      pair_low_re_q[n] <= add_low(
          low_rr[2*n], ~low_ii[2*n], low_rr[2*n+1], ~low_ii[2*n+1], CARRY_W'(2)
      );
      pair_low_im_q[n] <= add_low(low_ri[2*n], low_ir[2*n], low_ri[2*n+1], low_ir[2*n+1], '0);
      pair_high_re_q[n] <= product_high(
          p_rr[2*n][P_W-1:LOW_W]
      ) + ~product_high(
          p_ii[2*n][P_W-1:LOW_W]
      ) + product_high(
          p_rr[2*n+1][P_W-1:LOW_W]
      ) + ~product_high(
          p_ii[2*n+1][P_W-1:LOW_W]
      ) + HIGH_W'(pair_low_re_q[n].carry);
      pair_high_im_q[n] <= product_high(
          p_ri[2*n][P_W-1:LOW_W]
      ) + product_high(
          p_ir[2*n][P_W-1:LOW_W]
      ) + product_high(
          p_ri[2*n+1][P_W-1:LOW_W]
      ) + product_high(
          p_ir[2*n+1][P_W-1:LOW_W]
      ) + HIGH_W'(pair_low_im_q[n].carry);
    end
    sum_low_re_q <= add_low(
        pair_low_re_q[0].low, pair_low_re_q[1].low, pair_low_re_q[2].low, pair_low_re_q[3].low, '0
    );
    sum_low_im_q <= add_low(
        pair_low_im_q[0].low, pair_low_im_q[1].low, pair_low_im_q[2].low, pair_low_im_q[3].low, '0
    );
    sum_high_re_q <= pair_high_re_q[0] + pair_high_re_q[1] + pair_high_re_q[2] +
                     pair_high_re_q[3] + HIGH_W'(sum_low_re_q.carry);
    sum_high_im_q <= pair_high_im_q[0] + pair_high_im_q[1] + pair_high_im_q[2] +
                     pair_high_im_q[3] + HIGH_W'(sum_low_im_q.carry);
  end

  // ACCUMULATOR
  // The start value is looked up from the stage before and registered by the
  // writeback, so the accumulator holds init - sum and no subtraction is left
  // after it. The high half of the start value is kept for the cycle after.
  logic               tail_valid;
  logic               tail_first;
  ctrl_t              tail_high;
  low_t               acc_low_re_q;
  low_t               acc_low_im_q;
  low_t               acc_low_re_d;
  low_t               acc_low_im_d;
  logic  [HIGH_W-1:0] acc_high_re_q;
  logic  [HIGH_W-1:0] acc_high_im_q;
  logic  [HIGH_W-1:0] init_high_re_q;
  logic  [HIGH_W-1:0] init_high_im_q;
  logic  [ LOW_W-1:0] out_low_re_q;
  logic  [ LOW_W-1:0] out_low_im_q;
  logic               out_valid_q;
  logic  [INFO_W-1:0] out_info_q;

  assign ahead_info_o = ctrl_q[DEPTH-4].info;
  assign look_valid_o = ctrl_q[DEPTH-2].valid && ctrl_q[DEPTH-2].first;
  assign look_info_o = ctrl_q[DEPTH-2].info;
  assign tail_valid = ctrl_q[DEPTH-1].valid;
  assign tail_first = ctrl_q[DEPTH-1].first;
  assign tail_high = ctrl_q[DEPTH];
  assign acc_low_re_d = add_low(
      tail_first ? init_re_i[LOW_W-1:0] : acc_low_re_q.low, ~sum_low_re_q.low, '0, '0, CARRY_W'(1)
  );
  assign acc_low_im_d = add_low(
      tail_first ? init_im_i[LOW_W-1:0] : acc_low_im_q.low, ~sum_low_im_q.low, '0, '0, CARRY_W'(1)
  );

  always_ff @(posedge clk_i) begin
    if (tail_valid) begin
      acc_low_re_q <= acc_low_re_d;
      acc_low_im_q <= acc_low_im_d;
    end
    if (tail_valid && tail_first) begin
      init_high_re_q <= init_re_i[SUM_W-1:LOW_W];
      init_high_im_q <= init_im_i[SUM_W-1:LOW_W];
    end
    if (tail_high.valid) begin
      acc_high_re_q <= (tail_high.first ? init_high_re_q : acc_high_re_q) +
                       ~sum_high_re_q + HIGH_W'(acc_low_re_q.carry);
      acc_high_im_q <= (tail_high.first ? init_high_im_q : acc_high_im_q) +
                       ~sum_high_im_q + HIGH_W'(acc_low_im_q.carry);
    end
    if (tail_high.valid && tail_high.last) begin
      out_low_re_q <= acc_low_re_q.low;
      out_low_im_q <= acc_low_im_q.low;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_info_q  <= '0;
    end else begin
      out_valid_q <= tail_high.valid && tail_high.last;
      if (tail_high.valid && tail_high.last) begin
        out_info_q <= tail_high.info;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_info_o  = out_info_q;
  assign out_re_o    = {acc_high_re_q, out_low_re_q};
  assign out_im_o    = {acc_high_im_q, out_low_im_q};

  always_comb begin
    busy_o = out_valid_q;
    for (int s = 0; s <= DEPTH; s++) begin
      busy_o = busy_o | ctrl_q[s].valid;
    end
  end

  `BZF_ASSERT_INIT(eight_lanes, LANES == 8)
  `BZF_ASSERT_INIT(split_below_sum, LOW_W < SUM_W && P_HIGH_W <= HIGH_W)
  `BZF_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `BZF_ASSERT(first_after_last, in_valid_i && ctrl_q[0].valid && !ctrl_q[0].last |-> !in_first_i)

endmodule
