// Reduced build configuration for equivalence proofs of mutants, never built as a product.
package bzf_cfg_pkg;

  localparam int unsigned NUM_ANT = 16;
  localparam int unsigned NUM_LAYER = 4;
  localparam int unsigned NUM_CAR = 2;
  localparam int unsigned NUM_LANE = 8;
  localparam int unsigned AXI_DW = 128;
  localparam bit PROD_LANE_COPY = 1'b1;

endpackage
