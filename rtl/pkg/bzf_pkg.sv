// Shared sizes, formats and unit interface types of the engine.
package bzf_pkg;

  import bzf_cfg_pkg::*;

  // BUILD SIZES
  localparam int unsigned CTX_PER_CAR = 4;
  localparam int unsigned NUM_CTX = NUM_CAR * CTX_PER_CAR;
  localparam int unsigned NUM_JSLOT = 2;
  localparam int unsigned NSUB_MAX = 69;
  localparam int unsigned RING_DEPTH = 4;

  localparam int unsigned CAR_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned SUB_W = 7;
  localparam int unsigned LAYER_W = $clog2(NUM_LAYER);
  localparam int unsigned AGE_W = 8;
  localparam int unsigned TAG_W = 8;

  // MEMORY LAYOUT
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned PAGE_W = ADDR_W - 12;
  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam int unsigned BEAT_OFS_W = $clog2(BEAT_BYTES);
  localparam int unsigned ENTRY_BITS = 32;
  localparam int unsigned ROW_BITS = NUM_ANT * ENTRY_BITS;
  localparam int unsigned ROW_BEATS = ROW_BITS / AXI_DW;
  localparam int unsigned SUB_BYTES = NUM_ANT * NUM_LAYER * 4;
  localparam int unsigned SUB_BEATS = SUB_BYTES / BEAT_BYTES;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned RD_OUTSTANDING = 16;
  localparam int unsigned EXP_TABLE_BYTES = 128;
  localparam int unsigned BANK_W_OFFSET = 4096;
  localparam int unsigned REC_BYTES = 16;
  localparam int unsigned AXI_ID_W = 4;

  // NUMERIC FORMATS
  localparam int unsigned IN_W = 16;  // H and W mantissas
  localparam int unsigned MANT_W = 18;  // internal block floating point
  localparam int unsigned ACC_W = 56;  // array accumulators
  localparam int unsigned SHIFT_W = 4;  // product left shift in lane mode
  localparam int unsigned TSHIFT_W = 7;  // signed equilibration shift t_i
  localparam int unsigned THR_W = 17;  // UQ1.16 thresholds
  localparam int unsigned RATIO_W = 16;  // UQ4.12 reported r
  localparam int unsigned RECIP_W = 18;  // reciprocal unit mantissas
  localparam int unsigned RECIP_EXP_W = 10;

  // ARRAY
  localparam int unsigned SEGS = NUM_ANT / NUM_LANE;  // lane groups per H row
  localparam int unsigned COLS_PER_GROUP = NUM_LANE / NUM_LAYER;  // series columns per group
  localparam int unsigned G_CYCLES = NUM_LAYER * (NUM_LAYER + 1) / 2 * SEGS;
  localparam int unsigned S_CYCLES = NUM_LAYER * NUM_LAYER / COLS_PER_GROUP;
  localparam int unsigned P_CYCLES = NUM_LAYER * NUM_LAYER * SEGS;
  localparam int unsigned COST_TERMS4 = G_CYCLES + 3 * S_CYCLES + P_CYCLES;
  localparam int unsigned COST_EXACT = G_CYCLES + P_CYCLES;

  localparam int unsigned ARR_CLIENTS = 3;
  localparam int unsigned ARR_GRAM = 0;
  localparam int unsigned ARR_NEU = 1;
  localparam int unsigned ARR_PROD = 2;

  // SCRATCHPAD AND RECIPROCAL CLIENTS
  localparam int unsigned HRD_CLIENTS = 2;
  localparam int unsigned HRD_GRAM = 0;
  localparam int unsigned HRD_PROD = 1;

  localparam int unsigned AUX_CLIENTS = 4;
  localparam int unsigned AUX_DOM = 0;
  localparam int unsigned AUX_NEU = 1;
  localparam int unsigned AUX_CHOL = 2;
  localparam int unsigned AUX_PROD = 3;
  localparam int unsigned AUX_WORDS = NUM_LAYER;  // one column of K entries per word
  localparam int unsigned AUX_BITS = NUM_LAYER * 2 * MANT_W;

  localparam int unsigned RECIP_CLIENTS = 4;
  localparam int unsigned RCP_DOM = 0;
  localparam int unsigned RCP_NEU = 1;
  localparam int unsigned RCP_CHOL = 2;
  localparam int unsigned RCP_PROD = 3;

  // BASIC TYPES
  typedef logic [CAR_W-1:0] car_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [SUB_W-1:0] sub_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic signed [7:0] exp_t;
  typedef logic jslot_t;

  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] im;
    logic signed [MANT_W-1:0] re;
  } cplx18_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } cplx_acc_t;

  typedef logic signed [TSHIFT_W-1:0] tshift_t;
  typedef tshift_t [NUM_LAYER-1:0] tvec_t;
  typedef cplx18_t [NUM_LAYER-1:0] krow_t;  // one row or column of a K x K matrix
  typedef cplx16_t [NUM_ANT-1:0] hrow_t;  // one H row, one entry per antenna

  typedef enum logic [1:0] {
    RES_NONE     = 2'd0,
    RES_WEIGHTS  = 2'd1,
    RES_SINGULAR = 2'd2,
    RES_STALE    = 2'd3
  } result_e;

  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_DEADLINE = 3'd1,
    CAUSE_WINDOW   = 3'd2,
    CAUSE_BUS      = 3'd3,
    CAUSE_DISABLE  = 3'd4
  } cause_e;

  typedef enum logic {
    PATH_SERIES = 1'b0,
    PATH_EXACT  = 1'b1
  } path_e;

  typedef enum logic [1:0] {
    JOB_FREE      = 2'd0,
    JOB_RUNNING   = 2'd1,
    JOB_COMMITTED = 2'd2,
    JOB_STALE     = 2'd3
  } job_state_e;

  // REGISTER FILE TO ENGINE
  typedef struct packed {
    logic             enable;       // software's CTRL.enable
    page_t            win_base;     // current window
    page_t            win_limit;
    addr_t            bank0;
    addr_t            bank1;
    sub_t             nsub;
    logic [7:0]       share_array;
    logic [7:0]       share_exact;
    logic [THR_W-1:0] thr1;
    logic [THR_W-1:0] thr2;
    logic [THR_W-1:0] thr3;
    logic [15:0]      sigma2_mant;
    exp_t             sigma2_exp;
    logic [15:0]      target_mant;
    exp_t             target_exp;
  } car_cfg_t;

  typedef struct packed {
    addr_t       h_base;
    addr_t       exp_base;
    addr_t       stat_base;
    logic [31:0] deadline;
    logic [31:0] tag;
  } desc_t;

  // JOB SLOT, copied at descriptor intake
  typedef struct packed {
    logic             valid;        // slot holds a job
    logic             running;      // previous job of the carrier has ended
    logic             aborted;
    cause_e           cause;
    sub_t             nsub;
    addr_t            h_base;
    addr_t            exp_base;
    addr_t            stat_base;
    addr_t            bank0;
    addr_t            bank1;
    logic [31:0]      deadline;
    logic [31:0]      tag;
    page_t            win_base;     // window at intake
    page_t            win_limit;
    logic [THR_W-1:0] thr1;
    logic [THR_W-1:0] thr2;
    logic [THR_W-1:0] thr3;
    logic [15:0]      sigma2_mant;
    exp_t             sigma2_exp;
    logic [15:0]      target_mant;
    exp_t             target_exp;
  } job_t;

  typedef job_t [NUM_JSLOT-1:0] car_jobs_t;
  typedef car_jobs_t [NUM_CAR-1:0] job_table_t;
  typedef car_cfg_t [NUM_CAR-1:0] cfg_table_t;

  // SUBBAND TOKEN carried through the stages
  typedef struct packed {
    car_t   car;
    jslot_t jslot;
    ctx_t   ctx;
    sub_t   sub;
    age_t   age;
  } sb_t;

  // what a status record reports
  typedef struct packed {
    result_e            result;
    path_e              path;
    logic [2:0]         terms;
    cause_e             cause;
    logic [RATIO_W-1:0] ratio;
    exp_t               e_out;
  } rec_info_t;

  // SCHEDULER AND FETCH
  typedef struct packed {
    ctx_t   ctx;
    car_t   car;
    jslot_t jslot;
    sub_t   sub;
  } fill_req_t;

  typedef struct packed {
    ctx_t   ctx;
    exp_t   h_exp;
    cause_e cause;  // CAUSE_NONE when the whole subband arrived
  } fill_done_t;

  // SCRATCHPAD PORTS
  typedef struct packed {
    car_t               car;
    ctx_t               ctx;
    logic [LAYER_W-1:0] row;
  } hrow_addr_t;

  typedef struct packed {
    hrow_addr_t addr;
    hrow_t      data;
  } hrow_wr_t;

  typedef struct packed {
    logic               we;
    car_t               car;
    ctx_t               ctx;
    logic [LAYER_W-1:0] word;
    krow_t              data;
  } aux_req_t;

  // ARRAY
  typedef enum logic {
    ARR_TREE = 1'b0,  // sum over lanes, one result per last
    ARR_LANE = 1'b1   // every lane accumulates its own sum
  } arr_mode_e;

  typedef cplx18_t [NUM_LANE-1:0] lane_ops_t;
  typedef cplx_acc_t [NUM_LANE-1:0] lane_sums_t;

  typedef struct packed {
    arr_mode_e          mode;
    logic               first;  // clears the accumulators
    logic               last;   // emits the result
    logic [SHIFT_W-1:0] shift;  // lane mode: product shifted left before accumulation
    tag_t               tag;
    lane_ops_t          a;
    lane_ops_t          b;
  } arr_issue_t;

  typedef struct packed {
    tag_t      tag;
    cplx_acc_t total;
  } arr_tree_res_t;

  typedef struct packed {
    tag_t       tag;
    lane_sums_t sums;
  } arr_lane_res_t;

  // RECIPROCAL UNIT
  typedef enum logic {
    RCP_INV   = 1'b0,  // 1/x
    RCP_RSQRT = 1'b1   // 1/sqrt(x)
  } rcp_op_e;

  // x = mant * 2^exp; y = mant * 2^exp with the mantissa normalized to [2^17, 2^18)
  typedef struct packed {
    rcp_op_e                       op;
    logic signed [RECIP_W:0]       mant;
    logic signed [RECIP_EXP_W-1:0] exp;
    tag_t                          tag;
  } rcp_req_t;

  typedef struct packed {
    logic                          err;   // input not positive, result saturated
    logic [RECIP_W-1:0]            mant;
    logic signed [RECIP_EXP_W-1:0] exp;
    tag_t                          tag;
  } rcp_resp_t;

  // GRAM TO DOMINANCE: one row of the normalized A per beat
  typedef struct packed {
    sb_t                sb;
    tvec_t              tshift;
    logic [LAYER_W-1:0] row;
    logic               last;
    krow_t              data;
  } a_row_t;

  // DOMINANCE TO SERIES: rows of A' with the decision
  typedef struct packed {
    sb_t                sb;
    logic [2:0]         terms;
    logic [LAYER_W-1:0] row;
    logic               last;
    krow_t              data;
  } s_row_t;

  typedef struct packed {
    sb_t                sb;
    path_e              path;
    logic [2:0]         terms;
    logic [RATIO_W-1:0] ratio;
    tvec_t              tshift;
  } dom_dec_t;

  // SCHEDULER TO PRODUCT
  typedef struct packed {
    sb_t       sb;
    logic      zero;    // singular: zero weights without an array pass
    tvec_t     tshift;
    rec_info_t info;
  } p_start_t;

  // PRODUCT AND SCHEDULER TO WRITER
  typedef struct packed {
    sb_t               sb;
    logic              last;  // last beat of the subband
    rec_info_t         info;  // valid with last
    logic [AXI_DW-1:0] data;
  } w_beat_t;

  typedef struct packed {
    sb_t       sb;
    rec_info_t info;
  } rec_req_t;

  // WRITER EVENTS
  typedef struct packed {
    car_t    car;
    jslot_t  jslot;
    sub_t    sub;
    result_e result;
    cause_e  cause;
  } res_evt_t;

  typedef struct packed {
    car_t        car;
    jslot_t      jslot;
    logic        flipped;   // 0: ended stale, without a flip
    cause_e      cause;
    logic [15:0] slot_num;
  } job_end_t;

  // ERROR AND STATUS EVENTS, per carrier
  typedef struct packed {
    logic deadline;
    logic ring;
    logic bus;
    logic window;
    logic rejected;
  } err_evt_t;

  typedef err_evt_t [NUM_CAR-1:0] err_vec_t;

  // read failures of a job, fetch to the job slots
  typedef struct packed {
    logic window;
    logic bus;
  } rd_fail_t;

  typedef rd_fail_t [NUM_JSLOT-1:0] car_rd_fail_t;
  typedef car_rd_fail_t [NUM_CAR-1:0] rd_fail_vec_t;

  typedef struct packed {
    logic enabled;
    logic idle;
    logic busy;
  } sched_status_t;

  typedef struct packed {
    car_t        car;
    jslot_t      jslot;
    logic [31:0] tag;
  } job_take_t;

  // HELPERS
  // A range [addr, addr + bytes) lies inside the pages [base, limit).
  function automatic logic range_in_window(addr_t addr, logic [ADDR_W:0] bytes, page_t base,
                                           page_t limit);
    logic [ADDR_W:0] lo;
    logic [ADDR_W:0] hi;
    logic [ADDR_W:0] win_lo;
    logic [ADDR_W:0] win_hi;
    lo = {1'b0, addr};
    hi = lo + bytes;
    win_lo = {1'b0, base, 12'h000};
    win_hi = {1'b0, limit, 12'h000};
    return (lo >= win_lo) && (hi <= win_hi) && (bytes != '0);
  endfunction

  // The window of a job is its intake window intersected with the current one.
  function automatic page_t max_page(page_t a, page_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic page_t min_page(page_t a, page_t b);
    return (a < b) ? a : b;
  endfunction

  // These helpers take whole structs and contexts so that callers pass them as they hold
  // them, and read only the window fields and the carrier bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_range_ok(addr_t addr, logic [ADDR_W:0] bytes, job_t job,
                                        car_cfg_t cfg);
    return range_in_window(addr, bytes, max_page(job.win_base, cfg.win_base),
                           min_page(job.win_limit, cfg.win_limit));
  endfunction

  function automatic car_t ctx_car(ctx_t ctx);
    return ctx[CTX_W-1-:CAR_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
