// Admission of held subbands to gram and of exact subbands to chol, and dispatch to prod.
module bzf_sched_issue
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input job_table_t jobs_i,

  // context table
  input logic   [NUM_CTX-1:0]              held_i,      // fetched, job running and not aborted
  input logic   [NUM_CTX-1:0]              cwait_i,     // waiting for chol, job live
  input logic   [NUM_CTX-1:0]              pwait_i,     // X written, job not aborted
  input jslot_t [NUM_CTX-1:0]              jslot_i,
  input sub_t   [NUM_CTX-1:0]              sub_i,
  input age_t   [NUM_CTX-1:0]              age_i,
  input exp_t   [NUM_CTX-1:0]              h_exp_i,
  input logic   [NUM_CTX-1:0]              singular_i,
  input tvec_t  [NUM_CTX-1:0]              tshift_i,
  input path_e  [NUM_CTX-1:0]              path_i,
  input logic   [NUM_CTX-1:0][        2:0] terms_i,
  input logic   [NUM_CTX-1:0][RATIO_W-1:0] ratio_i,
  input age_t                              age_count_i, // age given at the next admission

  // array admission
  input  logic               arr_pick_valid_i,
  input  car_t               arr_pick_i,
  input  logic [NUM_CAR-1:0] arr_backlog_i,
  input  logic [NUM_CAR-1:0] arr_weighted_i,    // carriers with a nonzero share
  output logic               g_load_o,
  output ctx_t               g_ctx_o,
  output logic               g_valid_o,
  input  logic               g_ready_i,
  output sb_t                g_sb_o,
  output exp_t               g_exp_o,
  input  logic               g_drop_hold_i,     // the refund port is taken by a decision
  output logic               g_drop_o,          // withdrawn uncomputed, a return of its passes
  output logic               g_drop_pass_o,     // return of the Gram pass, else its series steps
  output ctx_t               g_drop_ctx_o,

  // exact path admission
  input  logic               exact_pick_valid_i,
  input  car_t               exact_pick_i,
  input  logic [NUM_CAR-1:0] exact_backlog_i,
  input  logic [NUM_CAR-1:0] exact_weighted_i,
  output logic               c_load_o,
  output ctx_t               c_ctx_o,
  output logic               c_valid_o,
  input  logic               c_ready_i,
  output sb_t                c_sb_o,
  input  logic               c_done_valid_i,
  output logic               c_drop_o,            // withdrawn unfactored, counts as a chol done
  output ctx_t               c_drop_ctx_o,

  // product
  output logic     p_load_o,
  output ctx_t     p_ctx_o,
  output logic     p_valid_o,
  input  logic     p_ready_i,
  output p_start_t p_o,
  output logic     p_drop_o,     // withdrawn unread, its product pass owed again
  output ctx_t     p_drop_ctx_o
);

  `include "bzf_assert.svh"

  localparam int unsigned LOCAL_W = $clog2(CTX_PER_CAR);

  typedef logic [LOCAL_W-1:0] local_t;

  function automatic ctx_t ctx_of(car_t car, local_t local_idx);
    return {car[CTX_W-LOCAL_W-1:0], local_idx};
  endfunction

  // CARRIERS WITH WORK NOW
  logic [NUM_CAR-1:0] held_now;
  logic [NUM_CAR-1:0] waiting_now;

  always_comb begin
    held_now    = '0;
    waiting_now = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      held_now[ctx_car(ctx_t'(x))]    = held_now[ctx_car(ctx_t'(x))] | held_i[x];
      waiting_now[ctx_car(ctx_t'(x))] = waiting_now[ctx_car(ctx_t'(x))] | cwait_i[x];
    end
  end

  // The exact path's share-0 rule looks at the chol waits of the previous cycle, as the exact
  // admission's backlog does, to keep the context table off the exact deficit's charge input.
  logic [NUM_CAR-1:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_now;
    end
  end

  // FIRST CONTEXT OF EACH CARRIER, a cycle old
  // The choice is registered so that the admission pick only selects among carriers. A
  // context that left its state since is checked again at the load, which then waits.
  logic   [NUM_CAR-1:0] p_car_valid;
  local_t [NUM_CAR-1:0] p_car_first;
  logic   [NUM_CAR-1:0] p_car_valid_q;
  ctx_t   [NUM_CAR-1:0] p_car_ctx_q;
  logic                 p_first_valid;
  car_t                 p_first_car;

  logic   [NUM_CAR-1:0] g_first_valid;
  local_t [NUM_CAR-1:0] g_first;
  logic   [NUM_CAR-1:0] c_first_valid;
  local_t [NUM_CAR-1:0] c_first;
  logic   [NUM_CAR-1:0] g_first_valid_q;
  ctx_t   [NUM_CAR-1:0] g_first_q;
  logic   [NUM_CAR-1:0] c_first_valid_q;
  ctx_t   [NUM_CAR-1:0] c_first_q;

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_carrier
    logic [CTX_PER_CAR-1:0][7:0] sub_key;
    logic [CTX_PER_CAR-1:0][7:0] age_key;

    always_comb begin
      for (int unsigned k = 0; k < CTX_PER_CAR; k++) begin
        sub_key[k] = 8'(sub_i[c*CTX_PER_CAR+k]);
        age_key[k] = age_i[c*CTX_PER_CAR+k];
      end
    end

    bzf_sched_select #(
        .N      (CTX_PER_CAR),
        .KEY_W  (8),
        .WRAPPED(1'b0)
    ) u_g_first (
      .cand_i (held_i[c*CTX_PER_CAR+:CTX_PER_CAR]),
      .key_i  (sub_key),
      .valid_o(g_first_valid[c]),
      .idx_o  (g_first[c])
    );

    bzf_sched_select #(
        .N      (CTX_PER_CAR),
        .KEY_W  (8),
        .WRAPPED(1'b1)
    ) u_c_first (
      .cand_i (cwait_i[c*CTX_PER_CAR+:CTX_PER_CAR]),
      .key_i  (age_key),
      .valid_o(c_first_valid[c]),
      .idx_o  (c_first[c])
    );

    bzf_sched_select #(
        .N      (CTX_PER_CAR),
        .KEY_W  (8),
        .WRAPPED(1'b1)
    ) u_p_first (
      .cand_i (pwait_i[c*CTX_PER_CAR+:CTX_PER_CAR]),
      .key_i  (age_key),
      .valid_o(p_car_valid[c]),
      .idx_o  (p_car_first[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_first_valid_q <= '0;
      g_first_q       <= '0;
      c_first_valid_q <= '0;
      c_first_q       <= '0;
    end else begin
      g_first_valid_q <= g_first_valid;
      c_first_valid_q <= c_first_valid;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        g_first_q[c] <= ctx_of(car_t'(c), g_first[c]);
        c_first_q[c] <= ctx_of(car_t'(c), c_first[c]);
      end
    end
  end

  // OLDEST PRODUCT CANDIDATE
  // The oldest context of each carrier is registered, and the oldest of those is picked at the
  // load. The ages of the registered candidates are compared a cycle ahead, so the pick walks
  // the tree of bzf_sched_select, ties included, on stored compare bits only. A pick that left
  // PWAIT in the meantime is refused, which costs a cycle after a dispatch.
  logic [NUM_CAR-1:0][        7:0] p_car_age;
  logic [NUM_CAR-1:0][NUM_CAR-1:0] p_car_older_q;  // [m][n] for m above n, set where m is older
  logic [NUM_CAR-1:0]              p_tree_valid;
  car_t [NUM_CAR-1:0]              p_tree_car;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      automatic age_t [CTX_PER_CAR-1:0] car_age = age_i[c*CTX_PER_CAR+:CTX_PER_CAR];
      p_car_age[c] = car_age[p_car_first[c]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_car_valid_q <= '0;
      p_car_ctx_q   <= '0;
      p_car_older_q <= '0;
    end else begin
      p_car_valid_q <= p_car_valid;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        p_car_ctx_q[c] <= ctx_of(car_t'(c), p_car_first[c]);
      end
      for (int unsigned m = 1; m < NUM_CAR; m++) begin
        for (int unsigned n = 0; n < m; n++) begin
          automatic logic signed [7:0] age_diff = p_car_age[m] - p_car_age[n];
          p_car_older_q[m][n] <= (age_diff < 0);
        end
      end
    end
  end

  always_comb begin
    p_tree_valid = p_car_valid_q;
    for (int unsigned n = 0; n < NUM_CAR; n++) begin
      p_tree_car[n] = car_t'(n);
    end

    for (int unsigned level = 0; level < CAR_W; level++) begin
      for (int unsigned n = 0; n < NUM_CAR; n += (2 << level)) begin
        automatic int unsigned m = n + (1 << level);
        if (m < NUM_CAR) begin
          if (p_tree_valid[m] &&
              (!p_tree_valid[n] || p_car_older_q[p_tree_car[m]][p_tree_car[n]])) begin
            p_tree_car[n] = p_tree_car[m];
          end
          p_tree_valid[n] = p_tree_valid[n] || p_tree_valid[m];
        end
      end
    end

    p_first_valid = p_tree_valid[0];
    p_first_car   = p_tree_car[0];
  end

  // LOADS
  // The admission pick is a cycle old. A share-0 pick is dropped when a weighted carrier holds
  // a subband now, because such a carrier must be served first.
  logic g_valid_q;
  logic g_drop_q;  // withdrawn subband, its series steps not yet returned
  logic g_pass_q;  // withdrawn subband, its Gram pass not yet returned
  logic c_valid_q;
  logic c_drop_q;  // withdrawn subband not yet counted
  logic p_valid_q;
  ctx_t g_ctx;
  ctx_t c_ctx;
  ctx_t p_ctx;
  logic g_load;
  logic c_load;
  logic p_load;

  // A first context belongs to the running job of its carrier, which cannot end while the
  // context holds its subband. It leaves its state only by its own load, which the valid
  // blocks for a cycle, or by an abort of that job, so the charge needs no context lookup.
  logic [NUM_CAR-1:0] run_aborted;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      run_aborted[c] = (jobs_i[c][0].running && jobs_i[c][0].aborted) ||
                       (jobs_i[c][1].running && jobs_i[c][1].aborted);
    end
  end

  always_comb begin
    g_ctx = g_first_q[arr_pick_i];
    c_ctx = c_first_q[exact_pick_i];
    p_ctx = p_car_ctx_q[p_first_car];
    g_load = !g_valid_q && !g_drop_q && !g_pass_q && arr_pick_valid_i &&
             arr_backlog_i[arr_pick_i] && g_first_valid_q[arr_pick_i] && !run_aborted[arr_pick_i] &&
             (arr_weighted_i[arr_pick_i] || ((held_now & arr_weighted_i) == '0));
    c_load = !c_valid_q && !c_drop_q && exact_pick_valid_i && exact_backlog_i[exact_pick_i] &&
             c_first_valid_q[exact_pick_i] && !run_aborted[exact_pick_i] &&
             (exact_weighted_i[exact_pick_i] || ((waiting_q & exact_weighted_i) == '0));
    p_load = !p_valid_q && p_first_valid && pwait_i[p_ctx];
  end

  assign g_load_o = g_load;
  assign g_ctx_o  = g_ctx;
  assign c_load_o = c_load;
  assign c_ctx_o  = c_ctx;
  assign p_load_o = p_load;
  assign p_ctx_o  = p_ctx;

  // HANDSHAKE REGISTERS
  sb_t      g_sb_q;
  exp_t     g_exp_q;
  sb_t      c_sb_q;
  p_start_t p_q;

  // GRAM WAIT OF AN ABORTED JOB
  // A subband whose job is aborted while it waits for gram is withdrawn at the next edge. Its
  // series steps and then its Gram pass go back to the array admission through the refund
  // port, each in a cycle in which no path decision takes that port, and its product pass
  // through the owed passes of bzf_sched_return. No subband is loaded while a return is
  // pending, because the returns' context is read from g_sb_q and the charged fields of the
  // contexts must hold until then.
  logic     g_job_aborted;
  logic     g_withdraw;

  assign g_job_aborted = jobs_i[g_sb_q.car][g_sb_q.jslot].aborted;
  assign g_withdraw    = g_valid_q && !g_ready_i && g_job_aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_drop_q <= 1'b0;
      g_pass_q <= 1'b0;
    end else begin
      g_drop_q <= g_withdraw || (g_drop_q && g_drop_hold_i);
      g_pass_q <= (g_drop_q && !g_drop_hold_i) || (g_pass_q && g_drop_hold_i);
    end
  end

  assign g_drop_o      = (g_drop_q || g_pass_q) && !g_drop_hold_i;
  assign g_drop_pass_o = g_pass_q;
  assign g_drop_ctx_o  = g_sb_q.ctx;

  // PROD WAIT OF AN ABORTED JOB
  // A subband whose job is aborted while it waits for prod is withdrawn at the next edge. Its
  // product pass, counted as issued at the load, is owed again and returned as a skipped pass.
  logic p_job_aborted;
  logic p_withdraw;

  assign p_job_aborted = jobs_i[p_q.sb.car][p_q.sb.jslot].aborted;
  assign p_withdraw    = p_valid_q && !p_ready_i && p_job_aborted;
  assign p_drop_o      = p_withdraw;
  assign p_drop_ctx_o  = p_q.sb.ctx;

  // CHOL WAIT OF AN ABORTED JOB
  // A subband whose job is aborted while it waits for a chol slot is withdrawn at the next
  // edge and completes from c_drop_q. The drop waits while chol reports a done, so the exact
  // admission sees one completion a cycle. No subband is loaded while a drop is pending,
  // because the drop's context is read from c_sb_q.
  logic c_job_aborted;
  logic c_withdraw;

  assign c_job_aborted = jobs_i[c_sb_q.car][c_sb_q.jslot].aborted;
  assign c_withdraw    = c_valid_q && !c_ready_i && c_job_aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_drop_q <= 1'b0;
    end else begin
      c_drop_q <= c_withdraw || (c_drop_q && c_done_valid_i);
    end
  end

  assign c_drop_o     = c_drop_q && !c_done_valid_i;
  assign c_drop_ctx_o = c_sb_q.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
      g_sb_q    <= '0;
      g_exp_q   <= '0;
      c_valid_q <= 1'b0;
      c_sb_q    <= '0;
      p_valid_q <= 1'b0;
      p_q       <= '0;
    end else begin
      if (g_load) begin
        g_valid_q    <= 1'b1;
        g_sb_q.car   <= ctx_car(g_ctx);
        g_sb_q.jslot <= jslot_i[g_ctx];
        g_sb_q.ctx   <= g_ctx;
        g_sb_q.sub   <= sub_i[g_ctx];
        g_sb_q.age   <= age_count_i;
        g_exp_q      <= h_exp_i[g_ctx];
      end else if (g_ready_i || g_job_aborted) begin
        g_valid_q <= 1'b0;
      end

      if (c_load) begin
        c_valid_q    <= 1'b1;
        c_sb_q.car   <= ctx_car(c_ctx);
        c_sb_q.jslot <= jslot_i[c_ctx];
        c_sb_q.ctx   <= c_ctx;
        c_sb_q.sub   <= sub_i[c_ctx];
        c_sb_q.age   <= age_i[c_ctx];
      end else if (c_ready_i || c_job_aborted) begin
        c_valid_q <= 1'b0;
      end

      // The payload follows the pick while the register is empty, so the load only sets the
      // valid and its fanout stays small.
      if (p_load) begin
        p_valid_q <= 1'b1;
      end else if (p_ready_i || p_job_aborted) begin
        p_valid_q <= 1'b0;
      end
      if (!p_valid_q) begin
        p_q.sb.car      <= ctx_car(p_ctx);
        p_q.sb.jslot    <= jslot_i[p_ctx];
        p_q.sb.ctx      <= p_ctx;
        p_q.sb.sub      <= sub_i[p_ctx];
        p_q.sb.age      <= age_i[p_ctx];
        p_q.zero        <= singular_i[p_ctx];
        p_q.tshift      <= tshift_i[p_ctx];
        p_q.info.result <= singular_i[p_ctx] ? RES_SINGULAR : RES_WEIGHTS;
        p_q.info.path   <= path_i[p_ctx];
        p_q.info.terms  <= terms_i[p_ctx];
        p_q.info.cause  <= CAUSE_NONE;
        p_q.info.ratio  <= ratio_i[p_ctx];
        p_q.info.e_out  <= '0;
      end
    end
  end

  assign g_valid_o = g_valid_q;
  assign g_sb_o    = g_sb_q;
  assign g_exp_o   = g_exp_q;
  assign c_valid_o = c_valid_q;
  assign c_sb_o    = c_sb_q;
  assign p_valid_o = p_valid_q;
  assign p_o       = p_q;

  // CHECKS
  // The gram, chol and prod valids drop without a take only when the subband's job is aborted.
  `BZF_ASSERT(a_g_hold, (g_valid_o && !g_ready_i && !g_job_aborted) |=> g_valid_o)
  `BZF_ASSERT(a_g_stable, (g_valid_o && !g_ready_i) |=> $stable({g_sb_o, g_exp_o}))
  `BZF_ASSERT(a_g_withdrawn, g_withdraw |=> (!g_valid_o && g_drop_q))
  `BZF_ASSERT(a_g_drop_single, g_withdraw |-> !(g_drop_q || g_pass_q))
  `BZF_ASSERT(a_g_drop_one_part, !(g_drop_q && g_pass_q))
  `BZF_ASSERT(a_c_hold, (c_valid_o && !c_ready_i && !c_job_aborted) |=> c_valid_o)
  `BZF_ASSERT(a_c_stable, (c_valid_o && !c_ready_i) |=> $stable(c_sb_o))
  `BZF_ASSERT(a_c_withdrawn, c_withdraw |=> (!c_valid_o && c_drop_q))
  `BZF_ASSERT(a_c_drop_single, c_withdraw |-> !c_drop_q)
  `BZF_ASSERT(a_p_hold, (p_valid_o && !p_ready_i && !p_job_aborted) |=> p_valid_o)
  `BZF_ASSERT(a_p_stable, (p_valid_o && !p_ready_i) |=> $stable(p_o))
  `BZF_ASSERT(a_p_withdrawn, p_withdraw |=> !p_valid_o)
  `BZF_ASSERT(a_g_held, g_load |-> (held_i[g_ctx] && (ctx_car(g_ctx) == arr_pick_i)))
  `BZF_ASSERT(a_c_waiting, c_load |-> (cwait_i[c_ctx] && (ctx_car(c_ctx) == exact_pick_i)))
  `BZF_ASSERT(a_p_waiting, p_load |-> pwait_i[p_ctx])
  `BZF_ASSERT_KNOWN(a_valids_known, {g_valid_o, c_valid_o, p_valid_o})

endmodule
