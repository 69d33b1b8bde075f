// One complex multiplier lane with its own shifted accumulator.
module bzf_array_lane
  import bzf_pkg::*;
  import bzf_array_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // OPERANDS, from the issue select
  input cplx18_t a_i,
  input cplx18_t b_i,
  input logic    mult_en_i,  // the operand registers hold an issued set

  // STAGE ENABLES
  input logic               combine_en_i,
  input logic               shift_en_i,
  input logic [SHIFT_W-1:0] shift_i,
  input logic               acc_en_i,
  input logic               acc_first_i,

  output cplx_prod_t prod_o,  // to the adder tree
  output cplx_acc_t  sum_o    // a cycle after the accumulate
);

  `include "bzf_assert.svh"

  // BOOTH ROWS
  // Each real product is a*b = sum over k of d_k a 4^k, with the radix-4 Booth
  // digit d_k in -2..2 taken from b[2k+1:2k-1]. A negative row is the
  // complement of |d_k| a, and its +1 is collected in a correction word. The
  // imaginary-by-imaginary product enters the real part with every digit
  // negated. The rows of each component are reduced to a sum and a carry word
  // without any carry chain, and only the final add of the next stage has one.
  // The digits are coded ahead of the operand register, and each component
  // has its own copy of its operands, so that the row selects start from
  // registers.
  localparam int unsigned DIGITS = (MANT_W + 1) / 2;
  localparam int unsigned ROWS = 2 * DIGITS + 2;  // two products with their corrections
  localparam int unsigned ROW_W = MANT_W + 1;  // |d_k| a with its sign

  typedef booth_digit_t [DIGITS-1:0] digits_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] a_first;
    digits_t                  b_first;
    logic signed [MANT_W-1:0] a_second;
    digits_t                  b_second;
  } component_ops_t;

  typedef logic [DIGITS:0][PROD_W-1:0] booth_rows_t;  // the correction word on top
  typedef logic [ROWS-1:0][PROD_W-1:0] rows_t;

  typedef struct packed {
    prod_t sum;
    prod_t carry;
  } saved_t;

  function automatic digits_t booth_digits(logic signed [MANT_W-1:0] b);
    logic    [MANT_W:0] b_ext;
    digits_t            digits;
    b_ext = {b, 1'b0};
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      digits[digit] = booth_digit(b_ext[2*digit+:3]);
    end
    return digits;
  endfunction

  // Rows of d_k a for every digit, with the digit signs flipped when negate
  // is set.
  // A row is |d_k| a or its complement in ROW_W bits, placed at bit 2k. Its
  // sign s is not extended: the row carries ~s one bit above, and the
  // constant SIGN_FIX, which every product adds once, takes back 2^ROW_W for
  // each row. This keeps the rows narrow and the sign logic unshared.
  function automatic prod_t sign_fix();
    prod_t fix;
    fix = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      fix = fix - (PROD_W'(1) << (ROW_W + 2 * digit));
    end
    return fix;
  endfunction

  localparam prod_t SIGN_FIX = sign_fix();

  function automatic booth_rows_t booth_rows(logic signed [MANT_W-1:0] a, digits_t digits,
                                             logic negate);
    logic        [ROW_W-1:0] a_one;
    logic        [ROW_W-1:0] a_two;
    booth_rows_t             rows;
    a_one = ROW_W'(a);
    a_two = a_one << 1;
    rows  = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      logic             negative;
      logic [ROW_W-1:0] magnitude;
      logic [ROW_W-1:0] pattern;
      negative              = digits[digit].negative ^ negate;
      magnitude             = digits[digit].one ? a_one : (digits[digit].two ? a_two : '0);
      pattern               = negative ? ~magnitude : magnitude;
      rows[digit]           = PROD_W'({!pattern[ROW_W-1], pattern}) << (2 * digit);
      rows[DIGITS][2*digit] = negative;
    end
    rows[DIGITS] = rows[DIGITS] | SIGN_FIX;
    return rows;
  endfunction

  (* keep *)component_ops_t                 re_ops_q;
  (* keep *)component_ops_t                 im_ops_q;
  rows_t                          re_rows;
  rows_t                          im_rows;
  saved_t                         saved_re;
  saved_t                         saved_im;
  saved_t                         saved_re_q;
  saved_t                         saved_im_q;
  cplx_prod_t                     prod_q;
  logic signed    [SHIFTED_W-1:0] shifted_re_q;
  logic signed    [SHIFTED_W-1:0] shifted_im_q;

  // OPERANDS
  // Loaded on every cycle, because only the control pipeline says which
  // operand sets are real.
  always_ff @(posedge clk_i) begin
    re_ops_q <= '{
        a_first: a_i.re,
        b_first: booth_digits(b_i.re),
        a_second: a_i.im,
        b_second: booth_digits(b_i.im)
    };
    im_ops_q <= '{
        a_first: a_i.re,
        b_first: booth_digits(b_i.im),
        a_second: a_i.im,
        b_second: booth_digits(b_i.re)
    };
  end

  // CARRY-SAVE PRODUCTS
  assign re_rows = {
    booth_rows(re_ops_q.a_second, re_ops_q.b_second, 1'b1),
    booth_rows(re_ops_q.a_first, re_ops_q.b_first, 1'b0)
  };
  assign im_rows = {
    booth_rows(im_ops_q.a_second, im_ops_q.b_second, 1'b0),
    booth_rows(im_ops_q.a_first, im_ops_q.b_first, 1'b0)
  };

  bzf_array_csa #(
      .ROWS (ROWS),
      .WIDTH(PROD_W)
  ) u_csa_re (
    .rows_i (re_rows),
    .sum_o  (saved_re.sum),
    .carry_o(saved_re.carry)
  );

  bzf_array_csa #(
      .ROWS (ROWS),
      .WIDTH(PROD_W)
  ) u_csa_im (
    .rows_i (im_rows),
    .sum_o  (saved_im.sum),
    .carry_o(saved_im.carry)
  );

  always_ff @(posedge clk_i) begin
    if (mult_en_i) begin
      saved_re_q <= saved_re;
      saved_im_q <= saved_im;
    end
  end

  // COMPLEX PRODUCT
  always_ff @(posedge clk_i) begin
    if (combine_en_i) begin
      prod_q.re <= saved_re_q.sum + saved_re_q.carry;
      prod_q.im <= saved_im_q.sum + saved_im_q.carry;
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

  `BZF_ASSERT(a_lane_operands_known, mult_en_i |-> !$isunknown({re_ops_q, im_ops_q}))
  `BZF_ASSERT(a_lane_shift_known, shift_en_i |-> !$isunknown(shift_i))

endmodule
