// Signed value times an unsigned D^-1 mantissa, left as a sum and a carry word.
module bzf_neu_mul
  import bzf_pkg::*;
  import bzf_neu_pkg::*;
#(
  parameter int unsigned A_W   = V_W,
  parameter int unsigned OUT_W = Y_W
) (
  input  logic signed  [  A_W-1:0] a_i,
  input  mant_digits_t             digits_i,
  output logic         [OUT_W-1:0] sum_o,
  output logic         [OUT_W-1:0] carry_o
);

  `include "bzf_assert.svh"

  // One row of d_k a per Booth digit and a correction word, which carries the
  // +1 of every complemented row.
  localparam int unsigned ROWS = MANT_DIGITS + 1;
  localparam int unsigned ROW_W = A_W + 1;  // |d_k| a with its sign

  typedef logic [OUT_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;


  rows_t rows;

  // BOOTH ROWS
  // A row is |d_k| a or its complement in ROW_W bits at bit 2k, with ~sign one
  // bit above in place of the sign extension. SIGN_FIX takes back 2^ROW_W for
  // every row.
  function automatic word_t sign_fix();
    word_t fix;
    fix = '0;
    for (int unsigned digit = 0; digit < MANT_DIGITS; digit++) begin
      fix = fix - (OUT_W'(1) << (ROW_W + 2 * digit));
    end
    return fix;
  endfunction

  localparam word_t SIGN_FIX = sign_fix();

  always_comb begin
    logic [ROW_W-1:0] a_one;
    logic [ROW_W-1:0] a_two;
    a_one = ROW_W'(a_i);
    a_two = a_one << 1;
    rows  = '0;
    for (int unsigned digit = 0; digit < MANT_DIGITS; digit++) begin
      logic [ROW_W-1:0] magnitude;
      logic [ROW_W-1:0] pattern;
      magnitude = digits_i[digit].one ? a_one : (digits_i[digit].two ? a_two : '0);
      pattern = digits_i[digit].negative ? ~magnitude : magnitude;
      rows[digit] = OUT_W'({!pattern[ROW_W-1], pattern}) << (2 * digit);
      rows[MANT_DIGITS][2*digit] = digits_i[digit].negative;
    end
    rows[MANT_DIGITS] = rows[MANT_DIGITS] | SIGN_FIX;
  end

  // CARRY-SAVE TREE
  bzf_array_csa #(
      .ROWS (ROWS),
      .WIDTH(OUT_W)
  ) u_csa (
    .rows_i (rows),
    .sum_o  (sum_o),
    .carry_o(carry_o)
  );

  `BZF_ASSERT_INIT(a_mul_fits, OUT_W >= A_W + RECIP_W)

endmodule
