// Pipeline depths shared by the exact path modules.
package bzf_chol_pkg;

  localparam int unsigned CHOL_MUL_LATENCY = 4;  // bzf_chol_mul, operands to product
  localparam int unsigned CHOL_MUL_SHORT_LATENCY = 3;  // the same without the split final sum

endpackage
