// One complex multiplier lane with its own shifted accumulator.
module bzf_array_lane
  import bzf_pkg::*;
  import bzf_array_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // OPERANDS, from the broadcast register
  input logic    mult_en_i,
  input cplx18_t a_i,
  input cplx18_t b_i,

  // STAGE ENABLES
  input logic               combine_en_i,
  input logic               shift_en_i,
  input logic [SHIFT_W-1:0] shift_i,
  input logic               acc_en_i,
  input logic               acc_first_i,

  output cplx_prod_t prod_o,  // to the adder tree
  output cplx_acc_t  sum_o
);

  `include "bzf_assert.svh"

  localparam int unsigned PART_W = 2 * MANT_W;

  logic signed [   PART_W-1:0] re_re_q;
  logic signed [   PART_W-1:0] im_im_q;
  logic signed [   PART_W-1:0] re_im_q;
  logic signed [   PART_W-1:0] im_re_q;
  cplx_prod_t                  prod_q;
  logic signed [SHIFTED_W-1:0] shifted_re_q;
  logic signed [SHIFTED_W-1:0] shifted_im_q;

  // PARTIAL PRODUCTS
  always_ff @(posedge clk_i) begin
    if (mult_en_i) begin
      re_re_q <= a_i.re * b_i.re;
      im_im_q <= a_i.im * b_i.im;
      re_im_q <= a_i.re * b_i.im;
      im_re_q <= a_i.im * b_i.re;
    end
  end

  // COMPLEX PRODUCT
  always_ff @(posedge clk_i) begin
    if (combine_en_i) begin
      prod_q.re <= PROD_W'(re_re_q) - PROD_W'(im_im_q);
      prod_q.im <= PROD_W'(re_im_q) + PROD_W'(im_re_q);
    end
  end

  assign prod_o = prod_q;

  // SHIFT
  always_ff @(posedge clk_i) begin
    if (shift_en_i) begin
      shifted_re_q <= SHIFTED_W'(prod_q.re) <<< shift_i;
      shifted_im_q <= SHIFTED_W'(prod_q.im) <<< shift_i;
    end
  end

  // ACCUMULATE
  bzf_array_acc #(
      .VALUE_W(SHIFTED_W)
  ) u_acc_re (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (acc_en_i),
    .first_i(acc_first_i),
    .value_i(shifted_re_q),
    .sum_o  (sum_o.re)
  );

  bzf_array_acc #(
      .VALUE_W(SHIFTED_W)
  ) u_acc_im (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (acc_en_i),
    .first_i(acc_first_i),
    .value_i(shifted_im_q),
    .sum_o  (sum_o.im)
  );

  `BZF_ASSERT(a_lane_operands_known, mult_en_i |-> !$isunknown({a_i, b_i}))
  `BZF_ASSERT(a_lane_shift_known, shift_en_i |-> !$isunknown(shift_i))

endmodule
