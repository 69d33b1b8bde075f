// Eight complex multiply lanes and a pipelined adder tree, subtracted from a start value.
module bzf_chol_mac #(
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
  output logic [INFO_W-1:0] ahead_info_o,  // a stage before the lookahead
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
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned TREE_LEVELS = $clog2(LANES);
  localparam int unsigned DEPTH = 1 + MUL_LATENCY + 1 + TREE_LEVELS;  // before the accumulator

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [INFO_W-1:0] info;
  } ctrl_t;

  // CONTROL PIPELINE
  ctrl_t ctrl_q[DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < DEPTH; s++) begin
        ctrl_q[s] <= '0;
      end
    end else begin
      ctrl_q[0] <= '{valid: in_valid_i, first: in_first_i, last: in_last_i, info: in_info_i};
      for (int s = 1; s < DEPTH; s++) begin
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
  logic signed [P_W-1:0] p_rr[LANES];
  logic signed [P_W-1:0] p_ii[LANES];
  logic signed [P_W-1:0] p_ri[LANES];
  logic signed [P_W-1:0] p_ir[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_rr (
      .clk_i(clk_i),
      .a_i  (a_re_q[l]),
      .b_i  (b_re_q[l]),
      .p_o  (p_rr[l])
    );

    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_ii (
      .clk_i(clk_i),
      .a_i  (a_im_q[l]),
      .b_i  (b_im_q[l]),
      .p_o  (p_ii[l])
    );

    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_ri (
      .clk_i(clk_i),
      .a_i  (a_re_q[l]),
      .b_i  (b_im_q[l]),
      .p_o  (p_ri[l])
    );

    bzf_chol_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul_ir (
      .clk_i(clk_i),
      .a_i  (a_im_q[l]),
      .b_i  (b_re_q[l]),
      .p_o  (p_ir[l])
    );
  end

  // COMPLEX COMBINE AND ADDER TREE
  logic signed [SUM_W-1:0] tree_re_q[TREE_LEVELS+1][LANES];
  logic signed [SUM_W-1:0] tree_im_q[TREE_LEVELS+1][LANES];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      tree_re_q[0][l] <= SUM_W'(p_rr[l]) - SUM_W'(p_ii[l]);
      tree_im_q[0][l] <= SUM_W'(p_ri[l]) + SUM_W'(p_ir[l]);
    end
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      for (int n = 0; n < (LANES >> level); n++) begin
        tree_re_q[level][n] <= tree_re_q[level-1][2*n] + tree_re_q[level-1][2*n+1];
        tree_im_q[level][n] <= tree_im_q[level-1][2*n] + tree_im_q[level-1][2*n+1];
      end
    end
  end

  // ACCUMULATOR
  // The start value is looked up from the stage before and registered by the
  // writeback, so the accumulator holds init - sum and no subtraction is left
  // after it.
  ctrl_t                    tail;
  logic signed [ SUM_W-1:0] acc_re_q;
  logic signed [ SUM_W-1:0] acc_im_q;
  logic signed [ SUM_W-1:0] acc_re_d;
  logic signed [ SUM_W-1:0] acc_im_d;
  logic                     out_valid_q;
  logic        [INFO_W-1:0] out_info_q;

  assign ahead_info_o = ctrl_q[DEPTH-3].info;
  assign look_valid_o = ctrl_q[DEPTH-2].valid && ctrl_q[DEPTH-2].first;
  assign look_info_o  = ctrl_q[DEPTH-2].info;
  assign tail         = ctrl_q[DEPTH-1];
  assign acc_re_d     = (tail.first ? init_re_i : acc_re_q) - tree_re_q[TREE_LEVELS][0];
  assign acc_im_d     = (tail.first ? init_im_i : acc_im_q) - tree_im_q[TREE_LEVELS][0];

  always_ff @(posedge clk_i) begin
    if (tail.valid) begin
      acc_re_q <= acc_re_d;
      acc_im_q <= acc_im_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_info_q  <= '0;
    end else begin
      out_valid_q <= tail.valid && tail.last;
      if (tail.valid && tail.last) begin
        out_info_q <= tail.info;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_info_o  = out_info_q;
  assign out_re_o    = acc_re_q;
  assign out_im_o    = acc_im_q;

  always_comb begin
    busy_o = out_valid_q;
    for (int s = 0; s < DEPTH; s++) begin
      busy_o = busy_o | ctrl_q[s].valid;
    end
  end

  `BZF_ASSERT_INIT(lanes_power_of_two, (1 << TREE_LEVELS) == LANES)
  `BZF_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `BZF_ASSERT(first_after_last, in_valid_i && ctrl_q[0].valid && !ctrl_q[0].last |-> !in_first_i)

endmodule
