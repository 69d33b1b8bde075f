// Build configuration of the 64-antenna, 16-layer, four-carrier engine.
package bzf_cfg_pkg;

  localparam int unsigned NUM_ANT = 64;
  localparam int unsigned NUM_LAYER = 16;
  localparam int unsigned NUM_CAR = 4;
  localparam int unsigned NUM_LANE = 64;
  localparam int unsigned AXI_DW = 256;
  localparam bit PROD_LANE_COPY = 1'b0;  // array holds a lane result for product's capture

endpackage
