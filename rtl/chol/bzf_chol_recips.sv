// Refined pivot reciprocals of one subband and 1/d_j in the units of X.
module bzf_chol_recips
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_chol_pkg::*;
#(
  parameter  int unsigned RM_W  = 33,
  localparam int unsigned IDX_W = LAYER_W
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                          clear_i,
  input logic                          pivot_done_i,
  input logic        [      IDX_W-1:0] pivot_col_i,
  input logic        [       RM_W-1:0] pivot_r_mant_i,
  input logic signed [RECIP_EXP_W-1:0] pivot_r_exp_i,

  output logic [NUM_LAYER-1:0] known_o,

  // 1/d_col for the L scaling
  input  logic        [  NUM_LAYER-1:0] col_select_i,  // one-hot column
  output logic        [       RM_W-1:0] col_mant_o,
  output logic signed [RECIP_EXP_W-1:0] col_exp_o,

  // 1/d_col in X units for the start value of the inverse, looked up ahead
  input  logic [              IDX_W-1:0] ahead_col_i,  // column of the lookup two cycles on
  output logic [RM_W+CHOL_PROD_FRAC-1:0] fix_o
);

  `include "bzf_assert.svh"

  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned R_FIX_TOP = 8;  // the largest 1/d_j lies in [2^23, 2^24) units of X
  localparam int unsigned R_FIX_W = RM_W + CHOL_PROD_FRAC;
  localparam logic signed [RECIP_EXP_W-1:0] EXP_LOWEST = {1'b1, {(RECIP_EXP_W - 1) {1'b0}}};

  // RECIPROCALS
  logic        [       RM_W-1:0] mant_q    [K];
  logic signed [RECIP_EXP_W-1:0] exp_q     [K];
  logic signed [RECIP_EXP_W-1:0] exp_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_o   <= '0;
      exp_max_q <= '0;
      for (int j = 0; j < K; j++) begin
        mant_q[j] <= '0;
        exp_q[j]  <= '0;
      end
    end else if (clear_i) begin
      known_o   <= '0;
      exp_max_q <= EXP_LOWEST;
    end else if (pivot_done_i) begin
      known_o[pivot_col_i] <= 1'b1;
      mant_q[pivot_col_i]  <= pivot_r_mant_i;
      exp_q[pivot_col_i]   <= pivot_r_exp_i;
      if (pivot_r_exp_i > exp_max_q) begin
        exp_max_q <= pivot_r_exp_i;
      end
    end
  end

  always_comb begin
    col_mant_o = '0;
    col_exp_o  = '0;
    for (int j = 0; j < K; j++) begin
      col_mant_o |= mant_q[j] & {RM_W{col_select_i[j]}};
      col_exp_o |= exp_q[j] & {RECIP_EXP_W{col_select_i[j]}};
    end
  end

  // RECIPROCAL IN X UNITS
  // X is kept in units where the largest 1/d_j has its top bit at 2^23,
  // which leaves 23 bits of headroom for the entries of X above it. 1/d_j
  // goes to the accumulator with the product fraction, so it is only
  // shifted, never rounded. The mantissa and the shift are picked two cycles
  // ahead of the lookup and the shifted value one cycle ahead.
  logic [     RM_W-1:0] fix_mant_q;
  logic [RECIP_EXP_W:0] fix_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_mant_q <= '0;
      fix_drop_q <= '0;
      fix_o      <= '0;
    end else begin
      fix_mant_q <= mant_q[ahead_col_i];
      fix_drop_q <= (RECIP_EXP_W + 1)'(R_FIX_TOP) +
                    (RECIP_EXP_W + 1)'(exp_max_q - exp_q[ahead_col_i]);
      fix_o <= R_FIX_W'({fix_mant_q, CHOL_PROD_FRAC'(0)} >> fix_drop_q);
    end
  end

  `BZF_ASSERT(col_select_onehot, $onehot(col_select_i))
  `BZF_ASSERT(done_not_with_clear, !(clear_i && pivot_done_i))

endmodule
