// Pipeline depths shared by the exact path modules.
package bzf_chol_pkg;

  localparam int unsigned CHOL_MUL_LATENCY = 4;  // bzf_chol_mul, operands to product
  localparam int unsigned CHOL_MUL_SHORT_LATENCY = 3;  // the same without the split final sum

  localparam int unsigned CHOL_PROD_FRAC = 22;  // fraction bits of L, so of every MAC product

endpackage
