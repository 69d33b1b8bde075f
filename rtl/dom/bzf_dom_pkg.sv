// Sizes, types and arithmetic shared by the dominance check units.
package bzf_dom_pkg;

  import bzf_cfg_pkg::*;
  import bzf_pkg::*;

  // SIZES
  localparam int unsigned LEVELS = $clog2(NUM_LAYER);
  localparam int unsigned DIST_W = 5;  // t_j - t_min is at most 24
  localparam int unsigned MAG_W = MANT_W + 1;
  localparam int unsigned TERM_W = MAG_W + 24;
  localparam int unsigned ROWSUM_W = TERM_W + LAYER_W;
  localparam int unsigned POS_W = MANT_W - 1;  // a positive A'_ii
  localparam int unsigned SCALED_W = THR_W + POS_W + 24;
  localparam int unsigned CMP_W = ROWSUM_W + 16;
  localparam int unsigned NUM_THR = 3;
  localparam int unsigned LOW_W = 24;  // low part of the row sum tree
  localparam int unsigned TREE_LOW_W = LOW_W + LEVELS;
  localparam int unsigned TREE_HIGH_W = TERM_W - LOW_W + LEVELS;
  localparam int unsigned NIB_W = 4;  // granularity of the ratio window
  localparam int unsigned NUM_NIB = (ROWSUM_W + NIB_W - 1) / NIB_W;
  localparam int unsigned WIN_W = 20;  // row sum window, at least 17 significant bits
  localparam int unsigned OFS_W = $clog2(NUM_NIB * NIB_W);
  localparam int unsigned SLICE_W = 3;  // multiplier slices
  localparam int unsigned SLICES = 6;
  localparam int unsigned PAIR_W = WIN_W + 2 * SLICE_W;
  localparam int unsigned MUL_STAGES = 4;
  localparam int unsigned CMP_STAGE = (LEVELS + 1 > MUL_STAGES + 1) ? LEVELS + 1 : MUL_STAGES + 1;
  localparam int unsigned ROWSUM_DELAY = CMP_STAGE - LEVELS - 1;
  localparam int unsigned PROD_W = WIN_W + RECIP_W;
  localparam int unsigned WIDE_W = PROD_W + 17;
  localparam int unsigned Z_W = 18;
  localparam int unsigned QSH_W = RECIP_EXP_W + 1;
  localparam int unsigned COUNT_W = LAYER_W + 1;
  localparam logic [RATIO_W-1:0] RATIO_SAT = '1;

  typedef struct packed {
    logic [LAYER_W-1:0]               row;
    logic                             nonpos;     // A'_ii <= 0
    logic signed [MANT_W-1:0]         diag_mant;
    logic [DIST_W-1:0]                spread;
    logic [SCALED_W-1:0]              diag;
    logic [NUM_THR-1:0][SCALED_W-1:0] thr_diag;
  } side_t;

  typedef struct packed {
    logic [PAIR_W-1:0] carry;
    logic [PAIR_W-1:0] sum;
  } pair_cs_t;

  function automatic logic [MAG_W-1:0] abs_sum(cplx18_t entry);
    logic [MANT_W-1:0] re_mag;
    logic [MANT_W-1:0] im_mag;
    re_mag = entry.re[MANT_W-1] ? MANT_W'(-entry.re) : MANT_W'(entry.re);
    im_mag = entry.im[MANT_W-1] ? MANT_W'(-entry.im) : MANT_W'(entry.im);
    return MAG_W'(re_mag) + MAG_W'(im_mag);
  endfunction

  // Full adder row, carry shifted into place
  function automatic pair_cs_t compress(logic [PAIR_W-1:0] a, logic [PAIR_W-1:0] b,
                                        logic [PAIR_W-1:0] c);
    pair_cs_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Smallest shift of a row, as a tree
  function automatic tshift_t min_shift(tvec_t shifts);
    tshift_t lowest[NUM_LAYER];
    for (int unsigned col = 0; col < NUM_LAYER; col++) begin
      lowest[col] = shifts[col];
    end
    for (int unsigned span = 1; span < NUM_LAYER; span = span * 2) begin
      for (int unsigned col = 0; col + span < NUM_LAYER; col = col + 2 * span) begin
        if (lowest[col+span] < lowest[col]) begin
          lowest[col] = lowest[col+span];
        end
      end
    end
    return lowest[0];
  endfunction

endpackage
