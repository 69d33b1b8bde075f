// Build configuration of the 32-antenna, 8-layer, two-carrier engine.
package bzf_cfg_pkg;

  localparam int unsigned NUM_ANT = 32;
  localparam int unsigned NUM_LAYER = 8;
  localparam int unsigned NUM_CAR = 2;
  localparam int unsigned NUM_LANE = 16;
  localparam int unsigned AXI_DW = 128;
  localparam bit PROD_LANE_COPY = 1'b1;  // product copies a lane result and frees the array

endpackage
