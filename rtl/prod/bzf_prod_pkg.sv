// Held lane sums and the rounding and select functions of the weight product.
package bzf_prod_pkg;

  import bzf_pkg::*;

  // HELD SUMS
  localparam int unsigned MW = 20;  // lane sum mantissa after rounding
  localparam int unsigned LEN_W = 7;  // bit lengths of up to ACC_W bits

  // A lane sum is held as floor(2 x) of its scaled value and a flag for the bits below,
  // so the readers round to nearest, ties away from zero, without the wide add at capture.
  typedef struct packed {
    logic signed [MW:0] twice;
    logic               inexact;
  } held_t;

  typedef struct packed {
    held_t im;
    held_t re;
  } cplx_held_t;

  localparam int unsigned STORED_W = $bits(cplx_held_t);  // one complex entry of a bank

  // ROUNDING
  function automatic logic [LEN_W-1:0] bit_length(logic [ACC_W-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < ACC_W; b++) begin
      if (value[b]) begin
        bit_length = LEN_W'(b + 1);
      end
    end
  endfunction

  function automatic logic signed [MW-1:0] round_held(held_t held);
    logic up;
    up = !(held.twice[MW] && !held.inexact);
    return MW'((held.twice + $signed((MW + 1)'(up))) >>> 1);
  endfunction

  // PADDED SELECTS
  // A table of size entries read through an index of width bits is padded to 2^width slots.
  // A padded slot repeats the entry 2^width - size below it, which needs no more select
  // logic than a slot left undefined.
  function automatic int unsigned pad_source(int unsigned slot, int unsigned size,
                                             int unsigned width);
    return (slot < size) ? slot : slot - ((1 << width) - size);
  endfunction

endpackage
