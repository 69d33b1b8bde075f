// Job and subband scheduler of the engine.
module bzf_sched
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input cfg_table_t        cfg_i,
  input logic       [31:0] time_i,

  // descriptor rings
  input  logic  [NUM_CAR-1:0] ring_valid_i,
  input  desc_t [NUM_CAR-1:0] ring_desc_i,
  output logic  [NUM_CAR-1:0] ring_pop_o,
  output logic  [NUM_CAR-1:0] ring_flush_o,

  // jobs and status
  output job_table_t                  jobs_o,
  output logic                        job_take_valid_o,
  output job_take_t                   job_take_o,
  output sched_status_t [NUM_CAR-1:0] status_o,
  output err_vec_t                    err_o,

  // fetch
  output logic                       fill_valid_o,
  input  logic                       fill_ready_i,
  output fill_req_t                  fill_o,
  input  logic                       fill_done_valid_i,
  input  fill_done_t                 fill_done_i,
  input  logic         [NUM_CAR-1:0] fetch_idle_i,
  input  rd_fail_vec_t               rd_fail_i,

  // gram and dom
  output logic     g_valid_o,
  input  logic     g_ready_i,
  output sb_t      g_sb_o,
  output exp_t     g_exp_o,
  input  logic     arr_issue_fire_i,
  input  logic     dec_valid_i,
  input  dom_dec_t dec_i,

  // series
  input logic s_done_valid_i,
  input sb_t  s_done_i,

  // exact path
  output logic c_valid_o,
  input  logic c_ready_i,
  output sb_t  c_sb_o,
  input  logic c_done_valid_i,
  input  sb_t  c_done_i,
  input  logic c_singular_i,

  // product
  output logic     p_valid_o,
  input  logic     p_ready_i,
  output p_start_t p_o,
  input  logic     p_done_valid_i,
  input  sb_t      p_done_i,

  // writer
  output logic                   rec_valid_o,
  input  logic                   rec_ready_i,
  output rec_req_t               rec_o,
  input  logic     [NUM_CAR-1:0] job_end_valid_i,
  input  job_end_t [NUM_CAR-1:0] job_end_i,
  input  err_vec_t               err_wr_i,
  input  logic     [NUM_CAR-1:0] wr_idle_i
);

  `include "bzf_assert.svh"

  // Exact levels count chol subbands. A carrier gains its share for every subband that chol
  // finishes and pays the kept share sum for every admission.
  localparam int unsigned EXACT_COST = 1;
  localparam int unsigned SHARE_SUM_MAX = NUM_CAR * 255;
  localparam int unsigned SUM_W = $clog2(SHARE_SUM_MAX + 1);
  // A return is at most a product pass, three series steps or a Gram pass.
  localparam int unsigned STEPS_CYCLES = (3 * S_CYCLES > G_CYCLES) ? 3 * S_CYCLES : G_CYCLES;
  localparam int unsigned REFUND_CYCLES = (P_CYCLES > STEPS_CYCLES) ? P_CYCLES : STEPS_CYCLES;
  localparam int unsigned REFUND_W = $clog2(REFUND_CYCLES * SHARE_SUM_MAX + 1);
  localparam int unsigned EPOCH_W = 4;

  // JOBS
  logic                 fail_valid;
  car_t                 fail_car;
  jslot_t               fail_jslot;
  cause_e               fail_cause;
  logic   [NUM_CAR-1:0] drained;
  logic   [NUM_CAR-1:0] enabled;
  logic   [NUM_CAR-1:0] busy;
  logic   [NUM_CAR-1:0] idle;
  logic   [NUM_CAR-1:0] ctx_used;

  assign drained = ~ctx_used & fetch_idle_i & wr_idle_i;

  bzf_sched_jobs u_jobs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .time_i          (time_i),
    .ring_valid_i    (ring_valid_i),
    .ring_desc_i     (ring_desc_i),
    .ring_pop_o      (ring_pop_o),
    .ring_flush_o    (ring_flush_o),
    .jobs_o          (jobs_o),
    .job_take_valid_o(job_take_valid_o),
    .job_take_o      (job_take_o),
    .err_o           (err_o),
    .job_end_valid_i (job_end_valid_i),
    .job_end_i       (job_end_i),
    .err_wr_i        (err_wr_i),
    .fail_valid_i    (fail_valid),
    .fail_car_i      (fail_car),
    .fail_jslot_i    (fail_jslot),
    .fail_cause_i    (fail_cause),
    .drained_i       (drained),
    .enabled_o       (enabled),
    .busy_o          (busy),
    .idle_o          (idle),
    .rd_fail_i       (rd_fail_i)
  );

  // ADMISSION
  logic [ NUM_CAR-1:0]              arr_backlog;
  logic                             arr_pick_valid;
  car_t                             arr_pick;
  logic [   SUM_W-1:0]              arr_share_sum;
  logic                             arr_charge;
  car_t                             arr_charge_car;
  logic                             arr_refund;
  car_t                             arr_refund_car;
  logic [REFUND_W-1:0]              arr_refund_amount;
  logic [ EPOCH_W-1:0]              arr_refund_epoch;
  logic                             arr_refund_current;
  logic                             arr_skip;
  car_t                             arr_skip_car;
  logic [REFUND_W-1:0]              arr_skip_amount;
  logic [ EPOCH_W-1:0]              arr_skip_epoch;
  logic                             arr_skip_current;
  logic [ NUM_CAR-1:0][EPOCH_W-1:0] arr_epoch;
  // The exact path has no refunds, so its epochs are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ NUM_CAR-1:0][EPOCH_W-1:0] exact_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ NUM_CAR-1:0]              exact_backlog;
  logic                             exact_pick_valid;
  car_t                             exact_pick;
  logic [   SUM_W-1:0]              exact_share_sum;
  logic                             exact_charge;
  car_t                             exact_charge_car;
  logic [ NUM_CAR-1:0][        7:0] share_array;
  logic [ NUM_CAR-1:0][        7:0] share_exact;
  logic [ NUM_CAR-1:0]              arr_weighted;
  logic [ NUM_CAR-1:0]              exact_weighted;
  logic                             exact_drop;

  // Shares reach the admission units a cycle late, which only delays a change of weights by
  // one admission decision. Their compare chains then start at a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_array    <= '0;
      share_exact    <= '0;
      arr_weighted   <= '0;
      exact_weighted <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        share_array[c]    <= cfg_i[c].share_array;
        share_exact[c]    <= cfg_i[c].share_exact;
        arr_weighted[c]   <= (cfg_i[c].share_array != '0);
        exact_weighted[c] <= (cfg_i[c].share_exact != '0);
      end
    end
  end

  bzf_sched_admit #(
      .NUM_CARRIERS(NUM_CAR),
      .COST        (COST_TERMS4),
      .IN_FLIGHT   (NUM_CTX),
      .REFUND_W    (REFUND_W),
      .EPOCH_W     (EPOCH_W)
  ) u_admit_array (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .backlog_i     (arr_backlog),
    .share_i       (share_array),
    .gain_i        (arr_issue_fire_i),
    .charge_valid_i(arr_charge),
    .charge_idx_i  (arr_charge_car),
    .refund_valid_i(arr_refund && arr_refund_current),
    .refund_idx_i  (arr_refund_car),
    .refund_i      (arr_refund_amount),
    .refund_epoch_i(arr_refund_epoch),
    .skip_valid_i  (arr_skip && arr_skip_current),
    .skip_idx_i    (arr_skip_car),
    .skip_i        (arr_skip_amount),
    .skip_epoch_i  (arr_skip_epoch),
    .pick_valid_o  (arr_pick_valid),
    .pick_idx_o    (arr_pick),
    .share_sum_o   (arr_share_sum),
    .epoch_o       (arr_epoch)
  );

  bzf_sched_admit #(
      .NUM_CARRIERS(NUM_CAR),
      .COST        (EXACT_COST),
      .IN_FLIGHT   (NUM_CTX),
      .REFUND_W    (1),
      .EPOCH_W     (EPOCH_W)
  ) u_admit_exact (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .backlog_i     (exact_backlog),
    .share_i       (share_exact),
    .gain_i        (c_done_valid_i || exact_drop),
    .charge_valid_i(exact_charge),
    .charge_idx_i  (exact_charge_car),
    .refund_valid_i(1'b0),
    .refund_idx_i  ('0),
    .refund_i      ('0),
    .refund_epoch_i('0),
    .skip_valid_i  (1'b0),
    .skip_idx_i    ('0),
    .skip_i        ('0),
    .skip_epoch_i  ('0),
    .pick_valid_o  (exact_pick_valid),
    .pick_idx_o    (exact_pick),
    .share_sum_o   (exact_share_sum),
    .epoch_o       (exact_epoch)
  );

  // CONTEXTS
  bzf_sched_ctx #(
      .ARR_SUM_W(SUM_W),
      .REFUND_W (REFUND_W),
      .EPOCH_W  (EPOCH_W)
  ) u_ctx (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .jobs_i              (jobs_o),
    .fill_valid_o        (fill_valid_o),
    .fill_ready_i        (fill_ready_i),
    .fill_o              (fill_o),
    .fill_done_valid_i   (fill_done_valid_i),
    .fill_done_i         (fill_done_i),
    .fail_valid_o        (fail_valid),
    .fail_car_o          (fail_car),
    .fail_jslot_o        (fail_jslot),
    .fail_cause_o        (fail_cause),
    .arr_backlog_o       (arr_backlog),
    .arr_weighted_i      (arr_weighted),
    .arr_pick_valid_i    (arr_pick_valid),
    .arr_pick_i          (arr_pick),
    .arr_share_sum_i     (arr_share_sum),
    .arr_epoch_i         (arr_epoch),
    .arr_charge_o        (arr_charge),
    .arr_charge_car_o    (arr_charge_car),
    .arr_refund_o        (arr_refund),
    .arr_refund_car_o    (arr_refund_car),
    .arr_refund_amount_o (arr_refund_amount),
    .arr_refund_epoch_o  (arr_refund_epoch),
    .arr_refund_current_o(arr_refund_current),
    .arr_skip_o          (arr_skip),
    .arr_skip_car_o      (arr_skip_car),
    .arr_skip_amount_o   (arr_skip_amount),
    .arr_skip_epoch_o    (arr_skip_epoch),
    .arr_skip_current_o  (arr_skip_current),
    .g_valid_o           (g_valid_o),
    .g_ready_i           (g_ready_i),
    .g_sb_o              (g_sb_o),
    .g_exp_o             (g_exp_o),
    .dec_valid_i         (dec_valid_i),
    .dec_i               (dec_i),
    .s_done_valid_i      (s_done_valid_i),
    .s_done_i            (s_done_i),
    .exact_backlog_o     (exact_backlog),
    .exact_weighted_i    (exact_weighted),
    .exact_pick_valid_i  (exact_pick_valid),
    .exact_pick_i        (exact_pick),
    .exact_charge_o      (exact_charge),
    .exact_charge_car_o  (exact_charge_car),
    .c_valid_o           (c_valid_o),
    .c_ready_i           (c_ready_i),
    .c_sb_o              (c_sb_o),
    .c_done_valid_i      (c_done_valid_i),
    .c_done_i            (c_done_i),
    .c_singular_i        (c_singular_i),
    .c_drop_o            (exact_drop),
    .p_valid_o           (p_valid_o),
    .p_ready_i           (p_ready_i),
    .p_o                 (p_o),
    .p_done_valid_i      (p_done_valid_i),
    .p_done_i            (p_done_i),
    .rec_valid_o         (rec_valid_o),
    .rec_ready_i         (rec_ready_i),
    .rec_o               (rec_o),
    .ctx_used_o          (ctx_used)
  );

  // STATUS
  sched_status_t [NUM_CAR-1:0] status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        status_q[c].enabled <= enabled[c];
        status_q[c].idle    <= idle[c];
        status_q[c].busy    <= busy[c];
      end
    end
  end

  assign status_o = status_q;

  // CHECKS
  function automatic logic one_running(job_table_t jobs);
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      if (jobs[c][0].running && jobs[c][1].running) begin
        return 1'b0;
      end
      for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
        if (jobs[c][s].running && !jobs[c][s].valid) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `BZF_ASSERT(a_one_running_job, one_running(jobs_o))
  `BZF_ASSERT(a_take_then_valid,
              job_take_valid_o |-> jobs_o[job_take_o.car][job_take_o.jslot].valid)
  `BZF_ASSERT(a_g_carrier_running, g_valid_o |-> jobs_o[g_sb_o.car][g_sb_o.jslot].valid)
  `BZF_ASSERT(a_exact_sum_bounded, exact_share_sum <= SUM_W'(SHARE_SUM_MAX))
  `BZF_ASSERT_KNOWN(a_status_known, status_o)

`ifdef FORMAL
  assert property (@(posedge clk_i) !rst_ni || one_running(jobs_o));
`endif

endmodule
