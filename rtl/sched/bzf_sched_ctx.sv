// Subband context table of the scheduler, with its fill, issue, record and return blocks.
module bzf_sched_ctx
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned ARR_SUM_W = 10,
  parameter int unsigned REFUND_W  = 18,
  parameter int unsigned EPOCH_W   = 4
) (
  input logic       clk_i,
  input logic       rst_ni,
  input job_table_t jobs_i,

  // fetch
  output logic       fill_valid_o,
  input  logic       fill_ready_i,
  output fill_req_t  fill_o,
  input  logic       fill_done_valid_i,
  input  fill_done_t fill_done_i,
  output logic       fail_valid_o,
  output car_t       fail_car_o,
  output jslot_t     fail_jslot_o,
  output cause_e     fail_cause_o,

  // array admission
  output logic [NUM_CAR-1:0] arr_backlog_o,
  input logic [NUM_CAR-1:0] arr_weighted_i,  // carriers with a nonzero share
  input logic arr_pick_valid_i,
  input car_t arr_pick_i,
  input logic [ARR_SUM_W-1:0] arr_share_sum_i,
  input logic [NUM_CAR-1:0][EPOCH_W-1:0] arr_epoch_i,
  output logic arr_charge_o,
  output car_t arr_charge_car_o,
  output logic arr_refund_o,
  output car_t arr_refund_car_o,
  output logic [REFUND_W-1:0] arr_refund_amount_o,
  output logic [EPOCH_W-1:0] arr_refund_epoch_o,
  output logic arr_refund_current_o,  // no clear of the carrier since the charge
  output logic arr_skip_o,  // a charged product pass that never issues
  output car_t arr_skip_car_o,
  output logic [REFUND_W-1:0] arr_skip_amount_o,
  output logic [EPOCH_W-1:0] arr_skip_epoch_o,
  output logic arr_skip_current_o,
  output logic g_valid_o,
  input logic g_ready_i,
  output sb_t g_sb_o,
  output exp_t g_exp_o,
  input logic dec_valid_i,
  input dom_dec_t dec_i,
  input logic s_done_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Completion tokens are looked up by context only.
  input sb_t s_done_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // exact path admission
  output logic [NUM_CAR-1:0] exact_backlog_o,
  input  logic [NUM_CAR-1:0] exact_weighted_i,
  input  logic               exact_pick_valid_i,
  input  car_t               exact_pick_i,
  output logic               exact_charge_o,
  output car_t               exact_charge_car_o,
  output logic               c_valid_o,
  input  logic               c_ready_i,
  output sb_t                c_sb_o,
  input  logic               c_done_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  sb_t                c_done_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic               c_singular_i,
  output logic               c_drop_o,            // chol wait of an aborted job withdrawn

  // product and records
  output logic                   p_valid_o,
  input  logic                   p_ready_i,
  output p_start_t               p_o,
  input  logic                   p_done_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  sb_t                    p_done_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                   rec_valid_o,
  input  logic                   rec_ready_i,
  output rec_req_t               rec_o,
  output logic     [NUM_CAR-1:0] ctx_used_o
);

  `include "bzf_assert.svh"

  typedef enum logic [3:0] {
    CTX_FREE   = 4'd0,
    CTX_FILL   = 4'd1,  // fill requested or in flight
    CTX_HELD   = 4'd2,  // fetched, waiting for G
    CTX_GRAM   = 4'd3,  // in gram or dom
    CTX_SERIES = 4'd4,
    CTX_CWAIT  = 4'd5,  // exact path, waiting for chol
    CTX_CHOL   = 4'd6,
    CTX_PWAIT  = 4'd7,  // X written, waiting for prod
    CTX_PROD   = 4'd8,
    CTX_STALE  = 4'd9   // stale record owed
  } ctx_state_e;

  ctx_state_e [NUM_CTX-1:0]                state_q;
  jslot_t     [NUM_CTX-1:0]                jslot_q;
  sub_t       [NUM_CTX-1:0]                sub_q;
  age_t       [NUM_CTX-1:0]                age_q;
  logic       [NUM_CTX-1:0][  EPOCH_W-1:0] epoch_q;  // deficit epoch at admission
  exp_t       [NUM_CTX-1:0]                h_exp_q;
  logic       [NUM_CTX-1:0][ARR_SUM_W-1:0] share_sum_q;
  path_e      [NUM_CTX-1:0]                path_q;
  logic       [NUM_CTX-1:0][          2:0] terms_q;
  logic       [NUM_CTX-1:0][  RATIO_W-1:0] ratio_q;
  tvec_t      [NUM_CTX-1:0]                tshift_q;
  logic       [NUM_CTX-1:0]                singular_q;
  sub_t       [NUM_CAR-1:0][NUM_JSLOT-1:0] next_sub_q;  // first not fetched or recorded
  age_t                                    age_count_q;

  // JOB OF EACH CONTEXT
  logic       [NUM_CTX-1:0]                job_live;  // running and not aborted
  logic       [NUM_CTX-1:0]                job_aborted;
  car_t       [NUM_CTX-1:0]                ctx_carrier;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      ctx_carrier[x] = ctx_car(ctx_t'(x));
      job_aborted[x] = jobs_i[ctx_carrier[x]][jslot_q[x]].aborted;
      job_live[x]    = jobs_i[ctx_carrier[x]][jslot_q[x]].running && !job_aborted[x];
    end
  end

  // STATE VECTORS
  logic [NUM_CTX-1:0] ctx_free;
  logic [NUM_CTX-1:0] ctx_held;
  logic [NUM_CTX-1:0] ctx_gram;
  logic [NUM_CTX-1:0] ctx_cwait;
  logic [NUM_CTX-1:0] ctx_pwait;
  logic [NUM_CTX-1:0] ctx_stale;
  logic [NUM_CTX-1:0] owed;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      ctx_free[x]  = (state_q[x] == CTX_FREE) && !owed[x];
      ctx_held[x]  = (state_q[x] == CTX_HELD) && job_live[x];
      ctx_gram[x]  = (state_q[x] == CTX_GRAM);
      ctx_cwait[x] = (state_q[x] == CTX_CWAIT) && job_live[x];
      ctx_pwait[x] = (state_q[x] == CTX_PWAIT) && !job_aborted[x];
      ctx_stale[x] = (state_q[x] == CTX_STALE);
    end
  end

  // FILLS
  logic fill_taken;

  bzf_sched_fill u_fill (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .jobs_i      (jobs_i),
    .ctx_free_i  (ctx_free),
    .next_sub_i  (next_sub_q),
    .fill_valid_o(fill_valid_o),
    .fill_ready_i(fill_ready_i),
    .fill_o      (fill_o),
    .fill_taken_o(fill_taken)
  );

  // PATH DECISION, registered at the port
  // The decision reaches the context table a cycle late, which only delays the refund and the
  // chol wait by a cycle. Its context decode then starts at a flop.
  // The fields are taken in every cycle and used only with dec_valid_q. An enable from
  // dec_valid_i would hang every bit of dec_q on the port net, which the border check times
  // unbuffered.
  logic     dec_valid_q;
  dom_dec_t dec_q;
  ctx_t     dec_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_q       <= '0;
    end else begin
      dec_valid_q <= dec_valid_i;
      dec_q       <= dec_i;
    end
  end

  assign dec_ctx = dec_q.sb.ctx;

  // ADMISSION AND DISPATCH
  logic [NUM_CAR-1:0] arr_backlog_q;
  logic [NUM_CAR-1:0] exact_backlog_q;
  logic               g_load;
  ctx_t               g_ctx;
  logic               c_load;
  ctx_t               c_ctx;
  logic               p_load;
  ctx_t               p_ctx;
  sb_t                g_sb;
  sb_t                c_sb;
  logic               c_drop;
  ctx_t               c_drop_ctx;
  logic               g_drop;
  logic               g_drop_pass;
  ctx_t               g_drop_ctx;
  logic               p_drop;
  ctx_t               p_drop_ctx;

  bzf_sched_issue u_issue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .jobs_i            (jobs_i),
    .held_i            (ctx_held),
    .cwait_i           (ctx_cwait),
    .pwait_i           (ctx_pwait),
    .jslot_i           (jslot_q),
    .sub_i             (sub_q),
    .age_i             (age_q),
    .h_exp_i           (h_exp_q),
    .singular_i        (singular_q),
    .tshift_i          (tshift_q),
    .path_i            (path_q),
    .terms_i           (terms_q),
    .ratio_i           (ratio_q),
    .age_count_i       (age_count_q),
    .arr_pick_valid_i  (arr_pick_valid_i),
    .arr_pick_i        (arr_pick_i),
    .arr_backlog_i     (arr_backlog_q),
    .arr_weighted_i    (arr_weighted_i),
    .g_load_o          (g_load),
    .g_ctx_o           (g_ctx),
    .g_valid_o         (g_valid_o),
    .g_ready_i         (g_ready_i),
    .g_sb_o            (g_sb),
    .g_exp_o           (g_exp_o),
    .g_drop_hold_i     (dec_valid_q),
    .g_drop_o          (g_drop),
    .g_drop_pass_o     (g_drop_pass),
    .g_drop_ctx_o      (g_drop_ctx),
    .exact_pick_valid_i(exact_pick_valid_i),
    .exact_pick_i      (exact_pick_i),
    .exact_backlog_i   (exact_backlog_q),
    .exact_weighted_i  (exact_weighted_i),
    .c_load_o          (c_load),
    .c_ctx_o           (c_ctx),
    .c_valid_o         (c_valid_o),
    .c_ready_i         (c_ready_i),
    .c_sb_o            (c_sb),
    .c_done_valid_i    (c_done_valid_i),
    .c_drop_o          (c_drop),
    .c_drop_ctx_o      (c_drop_ctx),
    .p_load_o          (p_load),
    .p_ctx_o           (p_ctx),
    .p_valid_o         (p_valid_o),
    .p_ready_i         (p_ready_i),
    .p_o               (p_o),
    .p_drop_o          (p_drop),
    .p_drop_ctx_o      (p_drop_ctx)
  );

  assign g_sb_o             = g_sb;
  assign c_sb_o             = c_sb;
  assign arr_charge_o       = g_load;
  assign arr_charge_car_o   = arr_pick_i;
  assign exact_charge_o     = c_load;
  assign exact_charge_car_o = exact_pick_i;
  assign c_drop_o           = c_drop;

  // STALE RECORDS
  logic rec_ctx_done;
  logic rec_slot_done;

  bzf_sched_rec u_rec (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .jobs_i     (jobs_i),
    .stale_i    (ctx_stale),
    .jslot_i    (jslot_q),
    .sub_i      (sub_q),
    .age_i      (age_q),
    .path_i     (path_q),
    .terms_i    (terms_q),
    .ratio_i    (ratio_q),
    .next_sub_i (next_sub_q),
    .rec_valid_o(rec_valid_o),
    .rec_ready_i(rec_ready_i),
    .rec_o      (rec_o),
    .ctx_done_o (rec_ctx_done),
    .slot_done_o(rec_slot_done)
  );

  // RETURNS TO THE ARRAY ADMISSION
  bzf_sched_return #(
      .SUM_W   (ARR_SUM_W),
      .REFUND_W(REFUND_W),
      .EPOCH_W (EPOCH_W)
  ) u_return (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .share_sum_i     (share_sum_q),
    .epoch_i         (epoch_q),
    .gram_i          (ctx_gram),
    .aborted_i       (job_aborted),
    .singular_i      (singular_q),
    .epoch_now_i     (arr_epoch_i),
    .charge_valid_i  (g_load),
    .charge_ctx_i    (g_ctx),
    .issue_valid_i   (p_load && !singular_q[p_ctx]),
    .issue_ctx_i     (p_ctx),
    .unissue_valid_i (p_drop && !singular_q[p_drop_ctx]),
    .unissue_ctx_i   (p_drop_ctx),
    .drop_valid_i    (g_drop),
    .drop_pass_i     (g_drop_pass),
    .drop_ctx_i      (g_drop_ctx),
    .dec_valid_i     (dec_valid_q),
    .dec_ctx_i       (dec_ctx),
    .dec_path_i      (dec_q.path),
    .dec_terms_i     (dec_q.terms),
    .refund_valid_o  (arr_refund_o),
    .refund_car_o    (arr_refund_car_o),
    .refund_amount_o (arr_refund_amount_o),
    .refund_epoch_o  (arr_refund_epoch_o),
    .refund_current_o(arr_refund_current_o),
    .skip_valid_o    (arr_skip_o),
    .skip_car_o      (arr_skip_car_o),
    .skip_amount_o   (arr_skip_amount_o),
    .skip_epoch_o    (arr_skip_epoch_o),
    .skip_current_o  (arr_skip_current_o),
    .owed_o          (owed)
  );

  // ADMISSION FIELDS
  // The age, epoch and share sum of an admission are written to its context a cycle after the
  // load, which keeps the load's fanout small. Nothing reads them before the decision.
  logic                 admit_q;
  ctx_t                 admit_ctx_q;
  age_t                 admit_age_q;
  logic [  EPOCH_W-1:0] admit_epoch_q;
  logic [ARR_SUM_W-1:0] admit_share_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q           <= 1'b0;
      admit_ctx_q       <= '0;
      admit_age_q       <= '0;
      admit_epoch_q     <= '0;
      admit_share_sum_q <= '0;
    end else begin
      admit_q           <= g_load;
      admit_ctx_q       <= g_ctx;
      admit_age_q       <= age_count_q;
      admit_epoch_q     <= arr_epoch_i[arr_pick_i];
      admit_share_sum_q <= arr_share_sum_i;
    end
  end

  // CONTEXT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {NUM_CTX{CTX_FREE}};
      jslot_q     <= '0;
      sub_q       <= '0;
      age_q       <= '0;
      epoch_q     <= '0;
      h_exp_q     <= '0;
      share_sum_q <= '0;
      path_q      <= {NUM_CTX{PATH_SERIES}};
      terms_q     <= '0;
      ratio_q     <= '0;
      tshift_q    <= '0;
      singular_q  <= '0;
      next_sub_q  <= '0;
      age_count_q <= '0;
    end else begin
      // jobs whose subbands were aborted in place
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (job_aborted[x] && ((state_q[x] == CTX_HELD) || (state_q[x] == CTX_CWAIT) ||
                               (state_q[x] == CTX_PWAIT))) begin
          state_q[x] <= CTX_STALE;
        end
      end

      // free slots start again at subband 0
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
          if (!jobs_i[c][s].valid) begin
            next_sub_q[c][s] <= '0;
          end
        end
      end

      // fill loaded in the previous cycle
      if (fill_taken) begin
        state_q[fill_o.ctx]                  <= CTX_FILL;
        jslot_q[fill_o.ctx]                  <= fill_o.jslot;
        sub_q[fill_o.ctx]                    <= fill_o.sub;
        path_q[fill_o.ctx]                   <= PATH_SERIES;
        terms_q[fill_o.ctx]                  <= '0;
        ratio_q[fill_o.ctx]                  <= '0;
        singular_q[fill_o.ctx]               <= 1'b0;
        next_sub_q[fill_o.car][fill_o.jslot] <= fill_o.sub + sub_t'(1);
      end

      // fill finished
      if (fill_done_valid_i) begin
        h_exp_q[fill_done_i.ctx] <= fill_done_i.h_exp;
        if ((fill_done_i.cause != CAUSE_NONE) || job_aborted[fill_done_i.ctx]) begin
          state_q[fill_done_i.ctx] <= CTX_STALE;
        end else begin
          state_q[fill_done_i.ctx] <= CTX_HELD;
        end
      end

      // admitted to G
      if (g_load) begin
        state_q[g_ctx] <= CTX_GRAM;
        age_count_q    <= age_count_q + age_t'(1);
      end
      if (admit_q) begin
        age_q[admit_ctx_q]       <= admit_age_q;
        epoch_q[admit_ctx_q]     <= admit_epoch_q;
        share_sum_q[admit_ctx_q] <= admit_share_sum_q;
      end

      // path decided, reported only if it came before an abort
      // A series subband is already on its way to neu when the decision comes, so an
      // aborted one stays tracked there until neu is done with its context.
      if (dec_valid_q) begin
        tshift_q[dec_ctx] <= dec_q.tshift;
        if (job_aborted[dec_ctx]) begin
          state_q[dec_ctx] <= (dec_q.path == PATH_EXACT) ? CTX_STALE : CTX_SERIES;
        end else begin
          path_q[dec_ctx]  <= dec_q.path;
          terms_q[dec_ctx] <= (dec_q.path == PATH_EXACT) ? 3'd0 : dec_q.terms;
          ratio_q[dec_ctx] <= dec_q.ratio;
          state_q[dec_ctx] <= (dec_q.path == PATH_EXACT) ? CTX_CWAIT : CTX_SERIES;
        end
      end

      // series finished
      if (s_done_valid_i) begin
        state_q[s_done_i.ctx] <= job_aborted[s_done_i.ctx] ? CTX_STALE : CTX_PWAIT;
      end

      // admitted to chol
      if (c_load) begin
        state_q[c_ctx] <= CTX_CHOL;
      end

      // exact path finished
      if (c_done_valid_i) begin
        singular_q[c_done_i.ctx] <= c_singular_i;
        state_q[c_done_i.ctx]    <= job_aborted[c_done_i.ctx] ? CTX_STALE : CTX_PWAIT;
      end

      // withdrawn from the gram, chol or prod wait
      if (g_drop && !g_drop_pass) begin
        state_q[g_drop_ctx] <= CTX_STALE;
      end
      if (c_drop) begin
        state_q[c_drop_ctx] <= CTX_STALE;
      end
      if (p_drop) begin
        state_q[p_drop_ctx] <= CTX_STALE;
      end

      // dispatched to prod
      if (p_load) begin
        state_q[p_ctx] <= CTX_PROD;
      end

      // prod has finished its reads
      if (p_done_valid_i) begin
        state_q[p_done_i.ctx] <= CTX_FREE;
      end

      // stale record loaded in the previous cycle
      if (rec_ctx_done) begin
        state_q[rec_o.sb.ctx] <= CTX_FREE;
      end
      if (rec_slot_done) begin
        next_sub_q[rec_o.sb.car][rec_o.sb.jslot] <= rec_o.sb.sub + sub_t'(1);
      end
    end
  end

  // BACKLOG
  // A subband offered to G or chol but not yet taken still counts for its carrier, so the
  // charge made at the pick is not cleared while the stage is busy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_backlog_q   <= '0;
      exact_backlog_q <= '0;
    end else begin
      arr_backlog_q   <= '0;
      exact_backlog_q <= '0;
      if (g_valid_o && !g_ready_i && job_live[g_sb.ctx]) begin
        arr_backlog_q[g_sb.car] <= 1'b1;
      end
      if (c_valid_o && !c_ready_i && job_live[c_sb.ctx]) begin
        exact_backlog_q[c_sb.car] <= 1'b1;
      end
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (ctx_held[x]) begin
          arr_backlog_q[ctx_carrier[x]] <= 1'b1;
        end
        if (ctx_cwait[x]) begin
          exact_backlog_q[ctx_carrier[x]] <= 1'b1;
        end
      end
    end
  end

  assign arr_backlog_o   = arr_backlog_q;
  assign exact_backlog_o = exact_backlog_q;

  // CONTEXT USE PER CARRIER
  always_comb begin
    ctx_used_o = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (state_q[x] != CTX_FREE) begin
        ctx_used_o[ctx_carrier[x]] = 1'b1;
      end
    end
    if (rec_valid_o) begin
      ctx_used_o[rec_o.sb.car] = 1'b1;
    end
  end

  // FAILED FILL
  always_comb begin
    fail_valid_o = fill_done_valid_i && (fill_done_i.cause != CAUSE_NONE);
    fail_car_o   = ctx_carrier[fill_done_i.ctx];
    fail_jslot_o = jslot_q[fill_done_i.ctx];
    fail_cause_o = fill_done_i.cause;
  end

  // CHECKS
  function automatic logic [NUM_CTX-1:0] owed_in_fill(ctx_state_e [NUM_CTX-1:0] states,
                                                      logic [NUM_CTX-1:0] owed_now);
    logic [NUM_CTX-1:0] result;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      result[x] = owed_now[x] && ((states[x] == CTX_FILL) || (states[x] == CTX_HELD));
    end
    return result;
  endfunction

  logic series_terms_ok;

  assign series_terms_ok = (dec_i.terms >= 3'd2) && (dec_i.terms <= 3'd4);

  `BZF_ASSERT(a_fill_done_expected, fill_done_valid_i |-> (state_q[fill_done_i.ctx] == CTX_FILL))
  `BZF_ASSERT(a_fill_taken_free, fill_taken |-> (state_q[fill_o.ctx] == CTX_FREE))
  `BZF_ASSERT(a_dec_terms_legal, (dec_valid_i && (dec_i.path == PATH_SERIES)) |-> series_terms_ok)
  `BZF_ASSERT(a_dec_expected, dec_valid_i |-> (state_q[dec_i.sb.ctx] == CTX_GRAM))
  `BZF_ASSERT(a_dec_held, dec_valid_q |-> (state_q[dec_ctx] == CTX_GRAM))
  `BZF_ASSERT(a_s_done_expected, s_done_valid_i |-> (state_q[s_done_i.ctx] == CTX_SERIES))
  `BZF_ASSERT(a_c_done_expected, c_done_valid_i |-> (state_q[c_done_i.ctx] == CTX_CHOL))
  `BZF_ASSERT(
      a_g_drop_expected,
      (g_drop && !g_drop_pass) |-> ((state_q[g_drop_ctx] == CTX_GRAM) && job_aborted[g_drop_ctx]))
  `BZF_ASSERT(a_c_drop_expected,
              c_drop |-> ((state_q[c_drop_ctx] == CTX_CHOL) && job_aborted[c_drop_ctx]))
  `BZF_ASSERT(a_p_drop_expected,
              p_drop |-> ((state_q[p_drop_ctx] == CTX_PROD) && job_aborted[p_drop_ctx]))
  `BZF_ASSERT(a_p_done_expected, p_done_valid_i |-> (state_q[p_done_i.ctx] == CTX_PROD))
  `BZF_ASSERT(a_g_running_job, g_load |-> job_live[g_ctx])
  `BZF_ASSERT(a_owed_not_refilled, owed_in_fill(state_q, owed) == '0)

endmodule
