// Subband contexts: fills, stage tracking, admission, product dispatch and stale records.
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
  output logic arr_skip_o,  // a singular subband skips its product pass
  output car_t arr_skip_car_o,
  output logic [REFUND_W-1:0] arr_skip_amount_o,
  output logic [EPOCH_W-1:0] arr_skip_epoch_o,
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

  localparam int unsigned SLOTS = NUM_CAR * NUM_JSLOT;
  localparam int unsigned REC_SOURCES = NUM_CTX + SLOTS;
  localparam int unsigned REC_IDX_W = $clog2(REC_SOURCES);

  ctx_state_e [NUM_CTX-1:0] state_q;
  jslot_t [NUM_CTX-1:0] jslot_q;
  sub_t [NUM_CTX-1:0] sub_q;
  age_t [NUM_CTX-1:0] age_q;
  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_q;  // deficit epoch of the carrier at admission
  exp_t [NUM_CTX-1:0] h_exp_q;
  logic [NUM_CTX-1:0][ARR_SUM_W-1:0] share_sum_q;
  path_e [NUM_CTX-1:0] path_q;
  logic [NUM_CTX-1:0][2:0] terms_q;
  logic [NUM_CTX-1:0][RATIO_W-1:0] ratio_q;
  tvec_t [NUM_CTX-1:0] tshift_q;
  logic [NUM_CTX-1:0] singular_q;
  sub_t [NUM_CAR-1:0][NUM_JSLOT-1:0] next_sub_q;  // first subband not yet fetched or recorded
  age_t age_count_q;

  logic fill_valid_q;
  fill_req_t fill_q;
  logic g_valid_q;
  sb_t g_sb_q;
  exp_t g_exp_q;
  logic c_valid_q;
  sb_t c_sb_q;
  logic p_valid_q;
  p_start_t p_q;
  logic rec_valid_q;
  rec_req_t rec_q;
  logic [NUM_CAR-1:0] arr_backlog_q;
  logic [NUM_CAR-1:0] exact_backlog_q;
  logic refund_valid_q;
  car_t refund_car_q;
  logic [REFUND_W-1:0] refund_amount_q;
  logic [EPOCH_W-1:0] refund_epoch_q;

  localparam int unsigned LOCAL_W = $clog2(CTX_PER_CAR);
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  function automatic ctx_t ctx_of(car_t car, logic [LOCAL_W-1:0] local_idx);
    return {car[CTX_W-LOCAL_W-1:0], local_idx};
  endfunction

  // First candidate by key: the oldest wrapped age, or the lowest plain key.
  function automatic logic [CTX_W:0] select_first(logic [NUM_CTX-1:0] cand,
                                                  logic [NUM_CTX-1:0][7:0] key, logic wrapped);
    logic [NUM_CTX-1:0]            valid;
    logic [NUM_CTX-1:0][      7:0] best_key;
    logic [NUM_CTX-1:0][CTX_W-1:0] best_idx;
    valid = cand;
    best_key = key;
    for (int unsigned n = 0; n < NUM_CTX; n++) begin
      best_idx[n] = CTX_W'(n);
    end
    for (int unsigned level = 0; level < CTX_W; level++) begin
      for (int unsigned n = 0; n < NUM_CTX; n += (2 << level)) begin
        automatic int unsigned m = n + (1 << level);
        automatic logic later_wins;
        automatic logic signed [7:0] age_diff = best_key[m] - best_key[n];
        if (wrapped) begin
          later_wins = age_diff < 0;
        end else begin
          later_wins = best_key[m] < best_key[n];
        end
        if (valid[m] && (!valid[n] || later_wins)) begin
          best_key[n] = best_key[m];
          best_idx[n] = best_idx[m];
        end
        valid[n] = valid[n] || valid[m];
      end
    end
    return {valid[0], best_idx[0]};
  endfunction

  // JOB OF EACH CONTEXT
  logic [NUM_CTX-1:0] job_live;  // running and not aborted
  logic [NUM_CTX-1:0] job_aborted;
  car_t [NUM_CTX-1:0] ctx_carrier;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      ctx_carrier[x] = ctx_car(ctx_t'(x));
      job_aborted[x] = jobs_i[ctx_carrier[x]][jslot_q[x]].aborted;
      job_live[x]    = jobs_i[ctx_carrier[x]][jslot_q[x]].running && !job_aborted[x];
    end
  end

  // FILL REQUESTS, oldest job first, round robin between carriers
  logic   [NUM_CAR-1:0] fill_req;
  jslot_t [NUM_CAR-1:0] fill_slot;
  ctx_t   [NUM_CAR-1:0] fill_ctx;

  function automatic logic slot_unfetched(logic valid, logic aborted, sub_t nsub, sub_t next_sub);
    return valid && !aborted && (next_sub < nsub);
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      automatic logic older = jobs_i[c][1].running ? 1'b1 : 1'b0;
      automatic
      logic
      older_wants = slot_unfetched(
          jobs_i[c][older].valid,
          jobs_i[c][older].aborted,
          jobs_i[c][older].nsub,
          next_sub_q[c][older]
      );
      automatic
      logic
      newer_wants = slot_unfetched(
          jobs_i[c][!older].valid,
          jobs_i[c][!older].aborted,
          jobs_i[c][!older].nsub,
          next_sub_q[c][!older]
      );
      automatic logic free_found = 1'b0;
      fill_ctx[c] = ctx_of(car_t'(c), '0);
      for (int unsigned k = CTX_PER_CAR; k > 0; k--) begin
        if (state_q[ctx_of(car_t'(c), LOCAL_W'(k-1))] == CTX_FREE) begin
          free_found  = 1'b1;
          fill_ctx[c] = ctx_of(car_t'(c), LOCAL_W'(k - 1));
        end
      end
      fill_slot[c] = older_wants ? older : !older;
      fill_req[c]  = free_found && (older_wants || newer_wants);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The arbiters' index outputs are used, not their one-hot grants.
  logic [NUM_CAR-1:0] fill_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  car_t               fill_car;
  logic               fill_pick;
  logic               fill_load;

  assign fill_load = !fill_valid_q && fill_pick;

  bzf_rr_arb #(
      .N(NUM_CAR)
  ) u_fill_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (fill_req),
    .accept_i   (fill_load),
    .gnt_o      (fill_gnt),
    .gnt_idx_o  (fill_car),
    .gnt_valid_o(fill_pick)
  );

  // G ADMISSION
  // The pick is a cycle old. A share-0 pick is dropped when a weighted carrier holds a
  // subband now, because such a carrier must be served first.
  logic [NUM_CAR-1:0] held_now;

  always_comb begin
    held_now = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if ((state_q[x] == CTX_HELD) && job_live[x]) begin
        held_now[ctx_carrier[x]] = 1'b1;
      end
    end
  end

  logic [NUM_CTX-1:0]      g_cand;
  logic [NUM_CTX-1:0][7:0] g_key;
  logic [    CTX_W:0]      g_sel;
  logic                    g_load;
  ctx_t                    g_ctx;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      g_cand[x] = (state_q[x] == CTX_HELD) && job_live[x] && (ctx_carrier[x] == arr_pick_i);
      g_key[x]  = 8'(sub_q[x]);
    end
    g_sel = select_first(g_cand, g_key, 1'b0);
    g_ctx = g_sel[CTX_W-1:0];
    g_load = !g_valid_q && arr_pick_valid_i && arr_backlog_q[arr_pick_i] && g_sel[CTX_W] &&
             (arr_weighted_i[arr_pick_i] || ((held_now & arr_weighted_i) == '0));
  end

  assign arr_charge_o     = g_load;
  assign arr_charge_car_o = arr_pick_i;

  // CHOL ADMISSION
  logic [NUM_CAR-1:0] waiting_now;

  always_comb begin
    waiting_now = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if ((state_q[x] == CTX_CWAIT) && job_live[x]) begin
        waiting_now[ctx_carrier[x]] = 1'b1;
      end
    end
  end

  logic [NUM_CTX-1:0]      c_cand;
  logic [NUM_CTX-1:0][7:0] age_key;
  logic [    CTX_W:0]      c_sel;
  logic                    c_load;
  ctx_t                    c_ctx;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      c_cand[x]  = (state_q[x] == CTX_CWAIT) && job_live[x] && (ctx_carrier[x] == exact_pick_i);
      age_key[x] = age_q[x];
    end
    c_sel = select_first(c_cand, age_key, 1'b1);
    c_ctx = c_sel[CTX_W-1:0];
    c_load = !c_valid_q && exact_pick_valid_i && exact_backlog_q[exact_pick_i] && c_sel[CTX_W] &&
             (exact_weighted_i[exact_pick_i] || ((waiting_now & exact_weighted_i) == '0));
  end

  assign exact_charge_o     = c_load;
  assign exact_charge_car_o = exact_pick_i;

  // P DISPATCH, oldest first
  logic [NUM_CTX-1:0] p_cand;
  logic [    CTX_W:0] p_sel;
  logic               p_load;
  ctx_t               p_ctx;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      p_cand[x] = (state_q[x] == CTX_PWAIT) && !job_aborted[x];
    end
    p_sel  = select_first(p_cand, age_key, 1'b1);
    p_ctx  = p_sel[CTX_W-1:0];
    p_load = !p_valid_q && p_sel[CTX_W];
  end

  // STALE RECORDS from contexts, then from subbands never fetched
  logic [REC_SOURCES-1:0] rec_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REC_SOURCES-1:0] rec_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  REC_IDX_W-1:0] rec_src;
  logic                   rec_pick;
  logic                   rec_load;

  always_comb begin
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      rec_req[x] = (state_q[x] == CTX_STALE);
    end
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
        rec_req[NUM_CTX + c * NUM_JSLOT + s] = jobs_i[c][s].valid && jobs_i[c][s].aborted &&
                                               (next_sub_q[c][s] < jobs_i[c][s].nsub);
      end
    end
  end

  assign rec_load = !rec_valid_q && rec_pick;

  bzf_rr_arb #(
      .N(REC_SOURCES)
  ) u_rec_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rec_req),
    .accept_i   (rec_load),
    .gnt_o      (rec_gnt),
    .gnt_idx_o  (rec_src),
    .gnt_valid_o(rec_pick)
  );

  logic   rec_from_ctx;
  ctx_t   rec_ctx;
  car_t   rec_car;
  jslot_t rec_slot;

  always_comb begin
    rec_from_ctx = (int'(rec_src) < NUM_CTX);
    rec_ctx      = ctx_t'(rec_src);
    // Slot sources follow the contexts, and NUM_CTX is a multiple of SLOTS.
    rec_car      = car_t'(rec_src[SLOT_IDX_W-1:1]);
    rec_slot     = rec_src[0];
    if (rec_from_ctx) begin
      rec_car  = ctx_carrier[rec_ctx];
      rec_slot = jslot_q[rec_ctx];
    end
  end

  // REFUND AT THE PATH DECISION
  ctx_t       dec_ctx;
  logic [1:0] refund_steps;

  always_comb begin
    dec_ctx = dec_i.sb.ctx;
    if (dec_i.path == PATH_EXACT) begin
      refund_steps = 2'd3;
    end else begin
      refund_steps = 2'(3'd4 - dec_i.terms);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refund_valid_q  <= 1'b0;
      refund_car_q    <= '0;
      refund_amount_q <= '0;
      refund_epoch_q  <= '0;
    end else begin
      refund_epoch_q <= epoch_q[dec_ctx];
      refund_valid_q <= dec_valid_i && (refund_steps != '0) && (state_q[dec_ctx] == CTX_GRAM);
      refund_car_q <= ctx_carrier[dec_ctx];
      refund_amount_q <= REFUND_W'(refund_steps) * REFUND_W'(share_sum_q[dec_ctx]) *
                         REFUND_W'(S_CYCLES);
    end
  end

  assign arr_refund_o        = refund_valid_q;
  assign arr_refund_car_o    = refund_car_q;
  assign arr_refund_amount_o = refund_amount_q;
  assign arr_refund_epoch_o  = refund_epoch_q;

  // REFUND OF A SKIPPED PRODUCT PASS
  // A singular subband gets zero weights without a product pass, so the P_CYCLES charged
  // for that pass at admission are returned when chol reports it.
  logic                skip_valid_q;
  car_t                skip_car_q;
  logic [REFUND_W-1:0] skip_amount_q;
  logic [ EPOCH_W-1:0] skip_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_valid_q  <= 1'b0;
      skip_car_q    <= '0;
      skip_amount_q <= '0;
      skip_epoch_q  <= '0;
    end else begin
      skip_valid_q  <= c_done_valid_i && c_singular_i;
      skip_car_q    <= ctx_carrier[c_done_i.ctx];
      skip_amount_q <= REFUND_W'(share_sum_q[c_done_i.ctx]) * REFUND_W'(P_CYCLES);
      skip_epoch_q  <= epoch_q[c_done_i.ctx];
    end
  end

  assign arr_skip_o        = skip_valid_q;
  assign arr_skip_car_o    = skip_car_q;
  assign arr_skip_amount_o = skip_amount_q;
  assign arr_skip_epoch_o  = skip_epoch_q;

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

      // fill issued
      if (fill_load) begin
        state_q[fill_ctx[fill_car]] <= CTX_FILL;
        jslot_q[fill_ctx[fill_car]] <= fill_slot[fill_car];
        sub_q[fill_ctx[fill_car]] <= next_sub_q[fill_car][fill_slot[fill_car]];
        path_q[fill_ctx[fill_car]] <= PATH_SERIES;
        terms_q[fill_ctx[fill_car]] <= '0;
        ratio_q[fill_ctx[fill_car]] <= '0;
        singular_q[fill_ctx[fill_car]] <= 1'b0;
        next_sub_q[fill_car][fill_slot[fill_car]] <=
            next_sub_q[fill_car][fill_slot[fill_car]] + sub_t'(1);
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
        state_q[g_ctx]     <= CTX_GRAM;
        age_q[g_ctx]       <= age_count_q;
        epoch_q[g_ctx]     <= arr_epoch_i[arr_pick_i];
        share_sum_q[g_ctx] <= arr_share_sum_i;
        age_count_q        <= age_count_q + age_t'(1);
      end

      // path decided, reported only if it came before an abort
      // A series subband is already on its way to neu when the decision comes, so an
      // aborted one stays tracked there until neu is done with its context.
      if (dec_valid_i) begin
        tshift_q[dec_ctx] <= dec_i.tshift;
        if (job_aborted[dec_ctx]) begin
          state_q[dec_ctx] <= (dec_i.path == PATH_EXACT) ? CTX_STALE : CTX_SERIES;
        end else begin
          path_q[dec_ctx]  <= dec_i.path;
          terms_q[dec_ctx] <= (dec_i.path == PATH_EXACT) ? 3'd0 : dec_i.terms;
          ratio_q[dec_ctx] <= dec_i.ratio;
          state_q[dec_ctx] <= (dec_i.path == PATH_EXACT) ? CTX_CWAIT : CTX_SERIES;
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

      // dispatched to prod
      if (p_load) begin
        state_q[p_ctx] <= CTX_PROD;
      end

      // prod has finished its reads
      if (p_done_valid_i) begin
        state_q[p_done_i.ctx] <= CTX_FREE;
      end

      // stale record taken
      if (rec_load) begin
        if (rec_from_ctx) begin
          state_q[rec_ctx] <= CTX_FREE;
        end else begin
          next_sub_q[rec_car][rec_slot] <= next_sub_q[rec_car][rec_slot] + sub_t'(1);
        end
      end
    end
  end

  // HANDSHAKE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_q       <= '0;
      g_valid_q    <= 1'b0;
      g_sb_q       <= '0;
      g_exp_q      <= '0;
      c_valid_q    <= 1'b0;
      c_sb_q       <= '0;
      p_valid_q    <= 1'b0;
      p_q          <= '0;
      rec_valid_q  <= 1'b0;
      rec_q        <= '0;
    end else begin
      if (fill_load) begin
        fill_valid_q <= 1'b1;
        fill_q.ctx   <= fill_ctx[fill_car];
        fill_q.car   <= fill_car;
        fill_q.jslot <= fill_slot[fill_car];
        fill_q.sub   <= next_sub_q[fill_car][fill_slot[fill_car]];
      end else if (fill_ready_i) begin
        fill_valid_q <= 1'b0;
      end

      if (g_load) begin
        g_valid_q    <= 1'b1;
        g_sb_q.car   <= ctx_carrier[g_ctx];
        g_sb_q.jslot <= jslot_q[g_ctx];
        g_sb_q.ctx   <= g_ctx;
        g_sb_q.sub   <= sub_q[g_ctx];
        g_sb_q.age   <= age_count_q;
        g_exp_q      <= h_exp_q[g_ctx];
      end else if (g_ready_i) begin
        g_valid_q <= 1'b0;
      end

      if (c_load) begin
        c_valid_q    <= 1'b1;
        c_sb_q.car   <= ctx_carrier[c_ctx];
        c_sb_q.jslot <= jslot_q[c_ctx];
        c_sb_q.ctx   <= c_ctx;
        c_sb_q.sub   <= sub_q[c_ctx];
        c_sb_q.age   <= age_q[c_ctx];
      end else if (c_ready_i) begin
        c_valid_q <= 1'b0;
      end

      if (p_load) begin
        p_valid_q       <= 1'b1;
        p_q.sb.car      <= ctx_carrier[p_ctx];
        p_q.sb.jslot    <= jslot_q[p_ctx];
        p_q.sb.ctx      <= p_ctx;
        p_q.sb.sub      <= sub_q[p_ctx];
        p_q.sb.age      <= age_q[p_ctx];
        p_q.zero        <= singular_q[p_ctx];
        p_q.tshift      <= tshift_q[p_ctx];
        p_q.info.result <= singular_q[p_ctx] ? RES_SINGULAR : RES_WEIGHTS;
        p_q.info.path   <= path_q[p_ctx];
        p_q.info.terms  <= terms_q[p_ctx];
        p_q.info.cause  <= CAUSE_NONE;
        p_q.info.ratio  <= ratio_q[p_ctx];
        p_q.info.e_out  <= '0;
      end else if (p_ready_i) begin
        p_valid_q <= 1'b0;
      end

      if (rec_load) begin
        rec_valid_q       <= 1'b1;
        rec_q.sb.car      <= rec_car;
        rec_q.sb.jslot    <= rec_slot;
        rec_q.info.result <= RES_STALE;
        rec_q.info.cause  <= jobs_i[rec_car][rec_slot].cause;
        rec_q.info.e_out  <= '0;
        if (rec_from_ctx) begin
          rec_q.sb.ctx     <= rec_ctx;
          rec_q.sb.sub     <= sub_q[rec_ctx];
          rec_q.sb.age     <= age_q[rec_ctx];
          rec_q.info.path  <= path_q[rec_ctx];
          rec_q.info.terms <= terms_q[rec_ctx];
          rec_q.info.ratio <= ratio_q[rec_ctx];
        end else begin
          rec_q.sb.ctx     <= ctx_of(rec_car, '0);
          rec_q.sb.sub     <= next_sub_q[rec_car][rec_slot];
          rec_q.sb.age     <= '0;
          rec_q.info.path  <= PATH_SERIES;
          rec_q.info.terms <= '0;
          rec_q.info.ratio <= '0;
        end
      end else if (rec_ready_i) begin
        rec_valid_q <= 1'b0;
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
      if (g_valid_q && !g_ready_i && job_live[g_sb_q.ctx]) begin
        arr_backlog_q[g_sb_q.car] <= 1'b1;
      end
      if (c_valid_q && !c_ready_i && job_live[c_sb_q.ctx]) begin
        exact_backlog_q[c_sb_q.car] <= 1'b1;
      end
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (job_live[x] && (state_q[x] == CTX_HELD)) begin
          arr_backlog_q[ctx_carrier[x]] <= 1'b1;
        end
        if (job_live[x] && (state_q[x] == CTX_CWAIT)) begin
          exact_backlog_q[ctx_carrier[x]] <= 1'b1;
        end
      end
    end
  end

  // CONTEXT USE PER CARRIER
  always_comb begin
    ctx_used_o = '0;
    for (int unsigned x = 0; x < NUM_CTX; x++) begin
      if (state_q[x] != CTX_FREE) begin
        ctx_used_o[ctx_carrier[x]] = 1'b1;
      end
    end
    if (rec_valid_q) begin
      ctx_used_o[rec_q.sb.car] = 1'b1;
    end
  end

  // FAILED FILL
  always_comb begin
    fail_valid_o = fill_done_valid_i && (fill_done_i.cause != CAUSE_NONE);
    fail_car_o   = ctx_carrier[fill_done_i.ctx];
    fail_jslot_o = jslot_q[fill_done_i.ctx];
    fail_cause_o = fill_done_i.cause;
  end

  assign fill_valid_o    = fill_valid_q;
  assign fill_o          = fill_q;
  assign g_valid_o       = g_valid_q;
  assign g_sb_o          = g_sb_q;
  assign g_exp_o         = g_exp_q;
  assign c_valid_o       = c_valid_q;
  assign c_sb_o          = c_sb_q;
  assign p_valid_o       = p_valid_q;
  assign p_o             = p_q;
  assign rec_valid_o     = rec_valid_q;
  assign rec_o           = rec_q;
  assign arr_backlog_o   = arr_backlog_q;
  assign exact_backlog_o = exact_backlog_q;

  // CHECKS
  logic series_terms_ok;

  assign series_terms_ok = (dec_i.terms >= 3'd2) && (dec_i.terms <= 3'd4);

  `BZF_ASSERT_HANDSHAKE(a_fill, fill_valid_o, fill_ready_i, fill_o)
  `BZF_ASSERT_HANDSHAKE(a_g, g_valid_o, g_ready_i, {g_sb_o, g_exp_o})
  `BZF_ASSERT_HANDSHAKE(a_c, c_valid_o, c_ready_i, c_sb_o)
  `BZF_ASSERT_HANDSHAKE(a_p, p_valid_o, p_ready_i, p_o)
  `BZF_ASSERT_HANDSHAKE(a_rec, rec_valid_o, rec_ready_i, rec_o)
  `BZF_ASSERT(a_fill_done_expected, fill_done_valid_i |-> (state_q[fill_done_i.ctx] == CTX_FILL))
  `BZF_ASSERT(a_dec_terms_legal, (dec_valid_i && (dec_i.path == PATH_SERIES)) |-> series_terms_ok)
  `BZF_ASSERT(a_dec_expected, dec_valid_i |-> (state_q[dec_ctx] == CTX_GRAM))
  `BZF_ASSERT(a_s_done_expected, s_done_valid_i |-> (state_q[s_done_i.ctx] == CTX_SERIES))
  `BZF_ASSERT(a_c_done_expected, c_done_valid_i |-> (state_q[c_done_i.ctx] == CTX_CHOL))
  `BZF_ASSERT(a_p_done_expected, p_done_valid_i |-> (state_q[p_done_i.ctx] == CTX_PROD))
  `BZF_ASSERT(a_fill_own_context, fill_valid_o |-> (ctx_car(fill_o.ctx) == fill_o.car))
  `BZF_ASSERT(a_g_running_job, g_load |-> job_live[g_ctx])
  `BZF_ASSERT_KNOWN(a_valids_known, {fill_valid_o, g_valid_o, c_valid_o, p_valid_o, rec_valid_o})

endmodule
