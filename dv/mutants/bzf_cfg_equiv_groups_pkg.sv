// Reduced build configuration with the four series groups of both builds, for equivalence proofs of mutants only.
package bzf_cfg_pkg;

  localparam int unsigned NUM_ANT = 16;
  localparam int unsigned NUM_LAYER = 4;
  localparam int unsigned NUM_CAR = 2;
  localparam int unsigned NUM_LANE = 4;
  localparam int unsigned AXI_DW = 128;
  localparam bit PROD_LANE_COPY = 1'b1;

endpackage
