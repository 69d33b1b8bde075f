// Sizes and types shared by the channel estimate reader.
package bzf_fetch_pkg;

  import bzf_cfg_pkg::*;
  import bzf_pkg::*;

  localparam int unsigned H_BURSTS = SUB_BEATS / BURST_MAX;  // H bursts per fill
  localparam int unsigned STEPS = H_BURSTS + 1;  // the exponent read comes last
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned BURST_BYTES = BURST_MAX * BEAT_BYTES;
  localparam int unsigned LOCAL_W = $clog2(CTX_PER_CAR);
  localparam int unsigned OUT_W = $clog2(RD_OUTSTANDING + 1);

  typedef logic [STEP_W-1:0] step_t;

  // one entry per outstanding burst, in issue order
  typedef struct packed {
    ctx_t                  ctx;
    logic                  exp;
    step_t                 step;
    logic [BEAT_OFS_W-1:0] ofs;
  } burst_t;

endpackage
