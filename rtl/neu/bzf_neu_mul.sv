// Signed value times an unsigned D^-1 mantissa, left as a sum and a carry word.
module bzf_neu_mul
  import bzf_pkg::*;
  import bzf_array_pkg::reduce_levels;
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
  // +1 of every complemented row. Three rows become two at each level.
  localparam int unsigned ROWS = MANT_DIGITS + 1;
  localparam int unsigned ROW_W = A_W + 1;  // |d_k| a with its sign

  typedef logic [OUT_W-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;

  localparam int unsigned LEVELS = reduce_levels(ROWS);

  rows_t rows;
  rows_t work [LEVELS+1];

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
  always_comb begin
    int unsigned count;
    int unsigned next_count;
    work[0] = rows;
    count   = ROWS;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      work[level+1] = '0;
      next_count    = 0;
      for (int unsigned index = 0; index < ROWS; index += 3) begin
        if (index + 3 <= count) begin
          work[level+1][next_count] = work[level][index] ^ work[level][index+1] ^
              work[level][index+2];
          work[level+1][next_count+1] = ((work[level][index] & work[level][index+1]) |
                                         (work[level][index] & work[level][index+2]) |
                                         (work[level][index+1] & work[level][index+2])) << 1;
          next_count = next_count + 2;
        end else begin
          for (int unsigned rest = index; rest < index + 3 && rest < ROWS; rest++) begin
            if (rest < count) begin
              work[level+1][next_count] = work[level][rest];
              next_count                = next_count + 1;
            end
          end
        end
      end
      count = next_count;
    end
  end

  assign sum_o   = work[LEVELS][0];
  assign carry_o = work[LEVELS][1];

  `BZF_ASSERT_INIT(a_mul_fits, OUT_W >= A_W + RECIP_W && LEVELS >= 1)

endmodule
