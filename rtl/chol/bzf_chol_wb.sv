// Writeback of the exact path MAC results.
module bzf_chol_wb
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_chol_pkg::*;
#(
  parameter  int unsigned SUM_W = 88,
  parameter  int unsigned W_W   = 48,
  parameter  int unsigned L_W   = 32,
  parameter  int unsigned RM_W  = 33,
  localparam int unsigned IDX_W = LAYER_W,
  localparam int unsigned SLOTS = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // start value of the next dot product, looked up a cycle ahead
  input  logic                    look_valid_i,
  input  logic                    look_inverse_i,
  input  logic                    look_partial_i,
  input  logic        [IDX_W-1:0] look_row_i,
  input  logic        [IDX_W-1:0] look_col_i,
  output logic signed [SUM_W-1:0] init_re_o,
  output logic signed [SUM_W-1:0] init_im_o,

  // finished dot products, init - sum
  input logic                    in_valid_i,
  input logic                    in_slot_i,
  input logic                    in_inverse_i,
  input logic                    in_partial_i,  // P_{j+1}: row j+1 against itself, k < j
  input logic        [IDX_W-1:0] in_row_i,
  input logic        [IDX_W-1:0] in_col_i,
  input logic signed [SUM_W-1:0] in_re_i,
  input logic signed [SUM_W-1:0] in_im_i,

  // A'[row][col] and 1/d_col in X units of each slot for the lookahead, and A'[row][row] for
  // the output
  input logic                                             look_slot_i,
  input cplx18_t     [SLOTS-1:0]                          base_i,
  input logic        [SLOTS-1:0][RM_W+CHOL_PROD_FRAC-1:0] r_fix_i,
  input logic signed [SLOTS-1:0][             MANT_W-1:0] diag_i,

  // results for the slot s1_slot_o
  output logic                     s1_slot_o,
  output logic                     s1_done_o,
  output logic                     pivot_valid_o,
  output logic                     partial_valid_o,
  output logic signed [   L_W-1:0] pivot_o,
  output logic signed [MANT_W-1:0] pivot_diag_o,

  output logic                    w_we_o,
  output logic                    w_mirror_o,
  output logic        [IDX_W-1:0] w_row_o,
  output logic        [IDX_W-1:0] w_col_o,
  output logic signed [  W_W-1:0] w_re_o,
  output logic signed [  W_W-1:0] w_im_o,
  output logic                    saturated_o, // the result was clipped to its format

  output logic busy_o
);

  `include "bzf_assert.svh"

  localparam int unsigned PROD_FRAC = CHOL_PROD_FRAC;
  localparam int unsigned A_ALIGN = 35;  // A' integer to Q1.30 with the product fraction

  typedef struct packed {
    logic signed [W_W-1:0] value;
    logic                  saturated;
  } rounded_t;

  // Increment by the round-up bit. A bit flips where every bit below it is
  // set, and those runs of ones are found by a prefix tree of depth log2 W_W,
  // because synthesis built the plain increment as a ripple chain.
  function automatic logic [W_W-1:0] increment(logic [W_W-1:0] value, logic up);
    logic [W_W-1:0] ones;  // bit b: value[b:0] is all ones
    ones = value;
    for (int span = 1; span < W_W; span = 2 * span) begin
      for (int b = W_W - 1; b >= span; b--) begin
        ones[b] = ones[b] & ones[b-span];
      end
    end
    return value ^ ({ones[W_W-2:0], 1'b1} & {W_W{up}});
  endfunction

  // Rounds x 2^-PROD_FRAC to nearest with ties away from zero and saturates
  // it to width bits. The range is checked on the truncated value by bit
  // reductions, which keeps a compare chain out of the cycle, and only a
  // narrow increment is left for the round-up bit.
  function automatic rounded_t round_saturate(logic signed [SUM_W-1:0] x, int unsigned width);
    logic signed [SUM_W-1:0] floor;
    logic signed [SUM_W-1:0] above;
    logic        [SUM_W-1:0] low_mask;
    logic        [SUM_W-1:0] low;
    logic signed [SUM_W-1:0] top;
    logic                    up;
    logic                    over;
    logic                    under;
    floor    = x >>> PROD_FRAC;
    above    = floor >>> (width - 1);
    low_mask = (SUM_W'(1) << (width - 1)) - SUM_W'(1);
    low      = floor & low_mask;
    top      = SUM_W'(low_mask);
    up       = x[PROD_FRAC-1] && !(x[SUM_W-1] && (x[PROD_FRAC-2:0] == '0));
    over     = !x[SUM_W-1] && ((above != '0) || (low == low_mask));
    under    = x[SUM_W-1] && ((above != '1) || (low == '0));
    if (over) begin
      return '{value: W_W'(top), saturated: 1'b1};
    end
    if (under) begin
      return '{value: W_W'(-top), saturated: 1'b1};
    end
    return '{value: increment(W_W'(floor), up), saturated: 1'b0};
  endfunction

  // START VALUE
  logic                    look_diag;
  logic signed [SUM_W-1:0] base_re;
  logic signed [SUM_W-1:0] base_im;

  assign look_diag = (look_row_i == look_col_i) || look_partial_i;

  always_comb begin
    if (!look_inverse_i) begin
      base_re = SUM_W'(base_i[look_slot_i].re) <<< A_ALIGN;
      base_im = SUM_W'(base_i[look_slot_i].im) <<< A_ALIGN;
    end else if (look_diag) begin
      base_re = SUM_W'(r_fix_i[look_slot_i]);
      base_im = '0;
    end else begin
      base_re = '0;
      base_im = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_valid_i) begin
      init_re_o <= base_re;
      init_im_o <= base_im;
    end
  end

  // ROUNDING AND SATURATION
  rounded_t value_re;
  rounded_t value_im;
  logic     diag;

  assign diag = (in_row_i == in_col_i) || in_partial_i;

  always_comb begin
    if (in_inverse_i) begin
      value_re = round_saturate(in_re_i, W_W);
      value_im = round_saturate(in_im_i, W_W);
    end else begin
      value_re = round_saturate(in_re_i, L_W);
      value_im = round_saturate(in_im_i, L_W);
    end
    if (diag) begin
      value_im = '0;
    end
  end

  // The strobes to the slots are decoded ahead of their registers, so that
  // every output leaves the writeback straight from a flop.
  logic                     s1_valid_q;
  logic                     s1_slot_q;
  logic                     s1_inverse_q;
  logic                     s1_pivot_q;
  logic                     s1_partial_q;
  logic                     s1_we_q;
  logic                     s1_saturated_q;
  logic        [ IDX_W-1:0] s1_row_q;
  logic        [ IDX_W-1:0] s1_col_q;
  logic signed [   W_W-1:0] s1_re_q;
  logic signed [   W_W-1:0] s1_im_q;
  logic signed [MANT_W-1:0] s1_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_slot_q      <= 1'b0;
      s1_inverse_q   <= 1'b0;
      s1_pivot_q     <= 1'b0;
      s1_partial_q   <= 1'b0;
      s1_we_q        <= 1'b0;
      s1_saturated_q <= 1'b0;
      s1_row_q       <= '0;
      s1_col_q       <= '0;
    end else begin
      s1_valid_q     <= in_valid_i;
      s1_pivot_q     <= in_valid_i && !in_inverse_i && diag && !in_partial_i;
      s1_partial_q   <= in_valid_i && in_partial_i;
      s1_we_q        <= in_valid_i && !(!in_inverse_i && diag);
      s1_saturated_q <= in_valid_i && (value_re.saturated || value_im.saturated);
      if (in_valid_i) begin
        s1_slot_q    <= in_slot_i;
        s1_inverse_q <= in_inverse_i;
        s1_row_q     <= in_row_i;
        s1_col_q     <= in_col_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_re_q   <= value_re.value;
      s1_im_q   <= value_im.value;
      s1_base_q <= diag_i[in_slot_i];
    end
  end

  // PIVOT AND W WRITE
  assign s1_slot_o       = s1_slot_q;
  assign s1_done_o       = s1_valid_q;
  assign pivot_valid_o   = s1_pivot_q;
  assign partial_valid_o = s1_partial_q;
  assign pivot_o         = L_W'(s1_re_q);
  assign pivot_diag_o    = s1_base_q;

  assign w_we_o          = s1_we_q;
  assign w_mirror_o      = s1_inverse_q;
  assign w_row_o         = s1_row_q;
  assign w_col_o         = s1_col_q;
  assign w_re_o          = s1_re_q;
  assign w_im_o          = s1_im_q;
  assign saturated_o     = s1_saturated_q;

  assign busy_o          = s1_valid_q;

  `BZF_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `BZF_ASSERT(partial_only_in_factorization, in_valid_i && in_partial_i |-> !in_inverse_i)

endmodule
