// Sizes and types shared by the series units.
package bzf_neu_pkg;

  import bzf_cfg_pkg::*;
  import bzf_pkg::*;
  import bzf_array_pkg::booth_digit_t;
  import bzf_array_pkg::booth_digit;

  localparam int unsigned CPG = COLS_PER_GROUP;
  localparam int unsigned GROUPS = NUM_LAYER / CPG;
  localparam int unsigned GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned ROW_CNT_W = $clog2(NUM_LAYER + 1);
  localparam int unsigned V_W = 50;  // delta term up to 2^48 plus E X below 2^40
  localparam int unsigned Y_W = V_W + RECIP_W;
  localparam int unsigned BLEN_W = $clog2(V_W + 1);
  localparam int unsigned LOW_W = V_W / 2;  // V arithmetic is split in halves
  localparam int unsigned HIGH_W = V_W - LOW_W;
  localparam int unsigned QUADS = NUM_LAYER / 4;
  localparam int unsigned XE_W = RECIP_EXP_W + 1;
  localparam int unsigned SH_W = XE_W + 1;
  localparam int unsigned MANT_DIGITS = RECIP_W / 2 + 1;  // radix-4 digits of an unsigned mantissa
  localparam int unsigned LEAD_W = 12;  // leading bits of |V| that the block exponent reads

  typedef logic signed [V_W-1:0] vval_t;
  typedef logic signed [Y_W-1:0] yval_t;
  typedef logic signed [XE_W-1:0] xexp_t;
  typedef logic signed [SH_W-1:0] shamt_t;
  typedef logic [BLEN_W-1:0] blen_t;
  typedef logic [2:0] step_t;
  typedef logic [GRP_W-1:0] grp_t;
  typedef logic [LEAD_W-1:0] lead_t;

  typedef struct packed {
    vval_t im;
    vval_t re;
  } cplxv_t;

  typedef logic [RECIP_W-1:0] dmant_t;  // D^-1 mantissa of one row
  typedef logic signed [RECIP_EXP_W-1:0] dexp_t;

  typedef booth_digit_t [MANT_DIGITS-1:0] mant_digits_t;

  typedef struct packed {
    logic               last;
    logic [LAYER_W-1:0] row;
    grp_t               grp;
    step_t              step;
  } sweep_tag_t;

  // Radix-4 Booth digits of an unsigned D^-1 mantissa, coded ahead of the
  // register that feeds the multipliers.
  function automatic mant_digits_t mant_digits(dmant_t mant);
    logic         [2*MANT_DIGITS:0] extended;
    mant_digits_t                   digits;
    extended = (2 * MANT_DIGITS + 1)'({mant, 1'b0});
    for (int unsigned digit = 0; digit < MANT_DIGITS; digit++) begin
      digits[digit] = booth_digit(extended[2*digit+:3]);
    end
    return digits;
  endfunction

endpackage
