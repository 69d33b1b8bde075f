// Deficit admission under a model of the scheduler and the array around it.
module bzf_fv_admit #(
  parameter int unsigned NUM_CARRIERS = 2,
  parameter int unsigned IN_FLIGHT = 2,
  parameter int unsigned G_STEPS = 1,  // Gram issue cycles
  parameter int unsigned S_STEPS = 1,  // issue cycles per series step
  parameter int unsigned P_STEPS = 1,  // product issue cycles
  parameter int unsigned SHARE_MAX = 3,
  parameter int unsigned EPOCH_W = 2,
  parameter bit STABLE_SHARES = 1'b0,
  parameter bit EXACT = 1'b0,  // exact path: cost 1 and no returns
  parameter int unsigned WINDOW = 32,  // admissions per service window
  localparam int unsigned COST = EXACT ? 1 : G_STEPS + 3 * S_STEPS + P_STEPS,
  localparam int unsigned GRAM = EXACT ? 1 : G_STEPS,  // cycles that issue before any return
  localparam int unsigned IDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
  localparam int unsigned SUM_W = $clog2(NUM_CARRIERS * 255 + 1),
  localparam int unsigned SHARE_SUM_MAX = NUM_CARRIERS * SHARE_MAX,
  localparam int unsigned REFUND_W = $clog2(COST * SHARE_SUM_MAX + 1),
  localparam int unsigned ENTRY_W = (IN_FLIGHT > 1) ? $clog2(IN_FLIGHT) : 1,
  localparam int unsigned OWED_W = $clog2(COST + 1),
  localparam int unsigned GRAM_W = $clog2(GRAM + 1),
  localparam int unsigned LEVEL_BITS = $clog2(longint'(NUM_CARRIERS) * longint'(NUM_CARRIERS) *
                                              (longint'(IN_FLIGHT) + 2) * longint'(COST) *
                                              longint'(SHARE_MAX) + 1),
  localparam longint unsigned BOUND = longint'(NUM_CARRIERS) * longint'(NUM_CARRIERS) *
                                      (longint'(IN_FLIGHT) + 2) * longint'(COST) *
                                      longint'(SHARE_MAX)
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic [NUM_CARRIERS-1:0]      backlog_i,
  input logic [NUM_CARRIERS-1:0][7:0] share_i,
  input logic                         gain_i,
  input logic [     ENTRY_W-1:0]      gain_entry_i,
  input logic                         charge_valid_i,
  input logic                         refund_valid_i,
  input logic [     ENTRY_W-1:0]      refund_entry_i,
  input logic [             1:0]      refund_steps_i,
  input logic                         skip_valid_i,
  input logic [     ENTRY_W-1:0]      skip_entry_i,
  input logic [      OWED_W-1:0]      skip_cycles_i,
  input logic                         drop_valid_i,
  input logic [     ENTRY_W-1:0]      drop_entry_i,
  input logic                         window_start_i
);

  // UNIT UNDER PROOF
  logic                                 pick_valid;
  logic [       IDX_W-1:0]              pick_idx;
  logic [       SUM_W-1:0]              share_sum;
  logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;
  logic [    REFUND_W-1:0]              refund_amount;
  logic [       IDX_W-1:0]              refund_idx;
  logic [     EPOCH_W-1:0]              refund_epoch;
  logic [    REFUND_W-1:0]              skip_amount;
  logic [       IDX_W-1:0]              skip_idx;
  logic [     EPOCH_W-1:0]              skip_epoch;
  logic                                 refund_taken;  // passed on with the current bit set
  logic                                 skip_taken;

  bzf_sched_admit #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .COST        (COST),
      .IN_FLIGHT   (IN_FLIGHT),
      .REFUND_W    (REFUND_W),
      .EPOCH_W     (EPOCH_W),
      .SHARE_MAX   (SHARE_MAX)
  ) u_admit (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .backlog_i     (backlog_i),
    .share_i       (share_i),
    .gain_i        (gain_i),
    .charge_valid_i(charge_valid_i),
    .charge_idx_i  (pick_idx),
    .refund_valid_i(refund_taken),
    .refund_idx_i  (refund_idx),
    .refund_i      (refund_amount),
    .refund_epoch_i(refund_epoch),
    .skip_valid_i  (skip_taken),
    .skip_idx_i    (skip_idx),
    .skip_i        (skip_amount),
    .skip_epoch_i  (skip_epoch),
    .pick_valid_o  (pick_valid),
    .pick_idx_o    (pick_idx),
    .share_sum_o   (share_sum),
    .epoch_o       (epoch)
  );

`ifdef FORMAL
`ifndef BZF_FV_FREE_START
  bzf_fv_reset u_fv_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
  );
`endif
`endif

  // KEPT SET AND UPDATE PHASE
  // The unit decides an update in a select cycle and loads the levels in the apply cycle after
  // it. The checks read the levels and the kept set that the pending update leaves, which are
  // the registers themselves in a select cycle, and the terms not yet in them: the step and
  // stage 1 in a select cycle, and what the step loads in an apply cycle.
  localparam int unsigned POT_W = LEVEL_BITS + 8;

  typedef logic signed [POT_W-1:0] pot_t;

  logic [NUM_CARRIERS-1:0]                 kept;
  logic                                    apply;  // the unit loads its select in this cycle
  logic [NUM_CARRIERS-1:0]                 clearing;  // the select of this cycle clears the level
  logic [NUM_CARRIERS-1:0]                 next_kept;  // kept set after the pending update
  logic [NUM_CARRIERS-1:0][LEVEL_BITS-1:0] next_level;  // levels after the pending update
  pot_t [NUM_CARRIERS-1:0]                 pending_step;  // every term on its way

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      kept[c] = backlog_i[c] && (share_i[c] != '0);
    end
    apply     = u_admit.apply_q;
    clearing  = u_admit.clear;
    next_kept = apply ? u_admit.select_kept_q : u_admit.kept_q;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      next_level[c] = apply ? u_admit.level_d[c] : u_admit.level_q[c];
      pending_step[c] = apply ?
          pot_t'($signed(u_admit.fold_net_q[c])) + pot_t'($signed(u_admit.return_kept[c])) +
          pot_t'($signed(u_admit.term_net[c])) :
          pot_t'($signed(u_admit.step_q[c])) + pot_t'($signed(u_admit.term_up[c])) -
          pot_t'($signed(u_admit.term_down[c]));
    end
  end

  // ADMITTED SUBBANDS
  // One entry per context that holds charged work, with the issue cycles that it still owes.
  // Cycles leave an entry by issue (gain), by the path decision (refund) or as a pass that is
  // known never to issue (skip), and the entry is freed when it owes nothing. The Gram pass
  // issues first, so the first gains of an entry are its Gram cycles. The current bit drops
  // at the first clear of the entry's carrier after its charge, and a return is passed on
  // only with the bit set, as bzf_sched does.
  logic [IN_FLIGHT-1:0]              entry_valid_q;
  logic [IN_FLIGHT-1:0]              entry_decided_q;
  logic [IN_FLIGHT-1:0]              entry_current_q;
  logic [IN_FLIGHT-1:0][  IDX_W-1:0] entry_car_q;
  logic [IN_FLIGHT-1:0][  SUM_W-1:0] entry_sum_q;
  logic [IN_FLIGHT-1:0][ OWED_W-1:0] entry_owed_q;
  logic [IN_FLIGHT-1:0][ GRAM_W-1:0] entry_gram_q;  // Gram cycles still to issue
  logic [IN_FLIGHT-1:0][EPOCH_W-1:0] entry_epoch_q;  // epoch at the charge
  logic [IN_FLIGHT-1:0]              entry_window_q;  // admitted inside the service window
  logic                              charge_prev_q;
  logic [  ENTRY_W-1:0]              newest_q;  // entry of the latest admission
  logic                              window_take;
  logic                              free_found;
  logic [  ENTRY_W-1:0]              free_entry;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int unsigned e = IN_FLIGHT; e > 0; e--) begin
      if (!entry_valid_q[e-1]) begin
        free_found = 1'b1;
        free_entry = ENTRY_W'(e - 1);
      end
    end
  end

  logic [OWED_W-1:0] refund_cycles;

  assign refund_cycles = OWED_W'(refund_steps_i) * OWED_W'(S_STEPS);
  assign refund_idx    = entry_car_q[refund_entry_i];
  assign refund_epoch  = entry_epoch_q[refund_entry_i];
  assign refund_amount = REFUND_W'(refund_cycles) * REFUND_W'(entry_sum_q[refund_entry_i]);
  assign refund_taken  = refund_valid_i && entry_current_q[refund_entry_i];
  assign skip_idx      = entry_car_q[skip_entry_i];
  assign skip_epoch    = entry_epoch_q[skip_entry_i];
  assign skip_amount   = REFUND_W'(skip_cycles_i) * REFUND_W'(entry_sum_q[skip_entry_i]);
  assign skip_taken    = skip_valid_i && entry_current_q[skip_entry_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_decided_q <= '0;
      entry_current_q <= '0;
      entry_car_q     <= '0;
      entry_sum_q     <= '0;
      entry_owed_q    <= '0;
      entry_gram_q    <= '0;
      entry_epoch_q   <= '0;
      entry_window_q  <= '0;
      newest_q        <= '0;
    end else begin
      for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
        if (clearing[entry_car_q[e]]) begin
          entry_current_q[e] <= 1'b0;
        end
      end

      if (gain_i) begin
        entry_owed_q[gain_entry_i] <= entry_owed_q[gain_entry_i] - OWED_W'(1);
        if (entry_gram_q[gain_entry_i] != '0) begin
          entry_gram_q[gain_entry_i] <= entry_gram_q[gain_entry_i] - GRAM_W'(1);
        end
      end

      if (refund_valid_i) begin
        entry_decided_q[refund_entry_i] <= 1'b1;
        entry_owed_q[refund_entry_i]    <= entry_owed_q[refund_entry_i] - refund_cycles;
      end

      if (skip_valid_i) begin
        entry_owed_q[skip_entry_i] <= entry_owed_q[skip_entry_i] - skip_cycles_i;
      end

      if (drop_valid_i) begin
        entry_valid_q[drop_entry_i]   <= 1'b0;
        entry_current_q[drop_entry_i] <= 1'b0;
        entry_window_q[drop_entry_i]  <= 1'b0;
      end

      if (charge_valid_i) begin
        entry_valid_q[free_entry]   <= 1'b1;
        entry_decided_q[free_entry] <= 1'b0;
        entry_current_q[free_entry] <= !clearing[pick_idx];
        entry_car_q[free_entry]     <= pick_idx;
        entry_sum_q[free_entry]     <= share_sum;
        entry_owed_q[free_entry]    <= OWED_W'(COST);
        entry_gram_q[free_entry]    <= GRAM_W'(GRAM);
        entry_epoch_q[free_entry]   <= epoch[pick_idx];
        entry_window_q[free_entry]  <= window_take;
        newest_q                    <= free_entry;
      end
    end
  end

  // ENVIRONMENT
  logic [NUM_CARRIERS-1:0][7:0] share_prev_q;
  logic                         gram_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_prev_q <= '0;
    end else begin
      share_prev_q <= share_i;
    end
  end

  always_comb begin
    gram_done = 1'b1;
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (!EXACT && entry_valid_q[e] && (ENTRY_W'(e) != newest_q) && (entry_gram_q[e] != '0)) begin
        gram_done = 1'b0;
      end
    end
  end

  // Each rule is one bit, so that the prover takes it as a clocked assumption and a
  // simulation checks its own stimulus against the same bits.
  logic rule_share;
  logic rule_charge;
  logic rule_gain;
  logic rule_refund;
  logic rule_skip;
  logic rule_drop;

  always_comb begin
    // shares stay within the reduced width of the proof
    rule_share = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if ({1'b0, share_i[c]} > 9'(SHARE_MAX)) begin
        rule_share = 1'b0;
      end
    end

    // The charge is the registered pick of a carrier still backlogged. Gram takes the
    // admitted subband only when the Gram pass before it is done, and the G stage register
    // is full in the cycle after an admission.
    rule_charge = !charge_valid_i ||
                  (pick_valid && backlog_i[pick_idx] && !charge_prev_q && free_found && gram_done);

    // issue cycles belong to admitted subbands that still owe them
    rule_gain = !gain_i || ((int'(gain_entry_i) < IN_FLIGHT) && entry_valid_q[gain_entry_i] &&
                            (entry_owed_q[gain_entry_i] != '0));

    // the path decision comes once per subband, after its Gram pass, and the exact path has none
    rule_refund = !refund_valid_i ||
                  (!EXACT && (int'(refund_entry_i) < IN_FLIGHT) && entry_valid_q[refund_entry_i] &&
                   !entry_decided_q[refund_entry_i] && (refund_steps_i != '0) &&
                   (entry_gram_q[refund_entry_i] == '0) &&
                   (entry_owed_q[refund_entry_i] >= refund_cycles) &&
                   !(gain_i && (gain_entry_i == refund_entry_i)));

    // A pass that is known never to issue can be returned at any time after the charge, also
    // while the Gram pass of its subband still runs (an abort), but never a Gram cycle.
    rule_skip = !skip_valid_i ||
                (!EXACT && (int'(skip_entry_i) < IN_FLIGHT) && entry_valid_q[skip_entry_i] &&
                 (skip_cycles_i != '0) &&
                 ((int'(entry_owed_q[skip_entry_i]) - int'(entry_gram_q[skip_entry_i])) >=
                  int'(skip_cycles_i)) &&
                 !(gain_i && (gain_entry_i == skip_entry_i)) &&
                 !(refund_valid_i && (refund_entry_i == skip_entry_i)));

    // an entry leaves when it owes no cycles
    rule_drop = !drop_valid_i ||
                ((int'(drop_entry_i) < IN_FLIGHT) && entry_valid_q[drop_entry_i] &&
                 (entry_owed_q[drop_entry_i] == '0) &&
                 !(gain_i && (gain_entry_i == drop_entry_i)) &&
                 !(refund_valid_i && (refund_entry_i == drop_entry_i)) &&
                 !(skip_valid_i && (skip_entry_i == drop_entry_i)) &&
                 !(charge_valid_i && (free_entry == drop_entry_i)));
  end

  logic rules_kept;

  assign rules_kept = rule_share && rule_charge && rule_gain && rule_refund && rule_skip &&
                      rule_drop;

  // Shares may take any value in the first cycle after reset. held_q says that no share has
  // changed since then.
  logic shares_seen_q;
  logic shares_held;
  logic held_q;
  logic steady;  // no share has changed since reset, this cycle included

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shares_seen_q <= 1'b0;
      held_q        <= 1'b1;
    end else begin
      shares_seen_q <= 1'b1;
      held_q        <= held_q && shares_held;
    end
  end

  assign shares_held = !shares_seen_q || (share_i == share_prev_q);
  assign steady      = held_q && shares_held;

  // LEVEL BOUND
  logic level_bounded;

  always_comb begin
    level_bounded = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (longint'(u_admit.level_q[c]) > BOUND) begin
        level_bounded = 1'b0;
      end
    end
  end

  // ENTRY INVARIANTS
  // A free entry holds nothing, a live one owes at most its cost with the Gram cycles first,
  // its current bit means that the epoch of the charge is still its carrier's epoch, and while
  // the shares are held its share sum counts its own carrier's share.
  logic entries_sound;

  always_comb begin
    entries_sound = 1'b1;
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (int'(entry_sum_q[e]) > SHARE_SUM_MAX) begin
        entries_sound = 1'b0;
      end
      if (!entry_valid_q[e]) begin
        if ((entry_owed_q[e] != '0) || (entry_gram_q[e] != '0) || entry_current_q[e] ||
            entry_window_q[e]) begin
          entries_sound = 1'b0;
        end
      end else begin
        if ((int'(entry_owed_q[e]) > COST) || (int'(entry_gram_q[e]) > GRAM) ||
            (int'(entry_gram_q[e]) > int'(entry_owed_q[e])) ||
            (int'(entry_owed_q[e]) - int'(entry_gram_q[e]) > int'(COST - GRAM)) ||
            (int'(entry_car_q[e]) >= NUM_CARRIERS) || (int'(entry_sum_q[e]) > SHARE_SUM_MAX) ||
            (entry_decided_q[e] && (entry_gram_q[e] != '0)) ||
            (entry_current_q[e] && (entry_epoch_q[e] != epoch[entry_car_q[e]])) ||
            (steady && (int'(entry_sum_q[e]) < int'(share_i[entry_car_q[e]])))) begin
          entries_sound = 1'b0;
        end
      end
    end
  end

  // STAGE INVARIANTS
  // The registered terms of the unit hold at most one charge, one refund and one skip per input
  // cycle, each within what the entries can return, and the charge is the cost of the newest
  // entry. A step folds two input cycles.
  localparam int unsigned RETURN_MAX = (COST - GRAM) * SHARE_SUM_MAX;

  logic stages_sound;

  always_comb begin
    stages_sound = ((u_admit.term_charge_q & (u_admit.term_charge_q - 1'b1)) == '0) &&
                   ((u_admit.term_refund_q & (u_admit.term_refund_q - 1'b1)) == '0) &&
                   ((u_admit.term_skip_q & (u_admit.term_skip_q - 1'b1)) == '0) &&
                   ((u_admit.term_charge_q == '0) ||
                    (int'(u_admit.term_cost_q) == COST * int'(entry_sum_q[newest_q]))) &&
                   ((u_admit.term_refund_q == '0) ||
                    (int'(u_admit.term_refund_amount_q) <= RETURN_MAX)) &&
                   ((u_admit.term_skip_q == '0) ||
                    (int'(u_admit.term_skip_amount_q) <= RETURN_MAX)) &&
                   ((u_admit.fold_refund_q & (u_admit.fold_refund_q - 1'b1)) == '0) &&
                   ((u_admit.fold_skip_q & (u_admit.fold_skip_q - 1'b1)) == '0) &&
                   ((u_admit.fold_refund_q == '0) ||
                    (int'(u_admit.fold_refund_amount_q) <= RETURN_MAX)) &&
                   ((u_admit.fold_skip_q == '0) ||
                    (int'(u_admit.fold_skip_amount_q) <= RETURN_MAX));
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if ((int'(u_admit.term_gain_q[c]) > SHARE_MAX) ||
          (int'($signed(u_admit.step_q[c])) < -int'(COST * SHARE_SUM_MAX)) ||
          (int'($signed(u_admit.step_q[c])) > int'(2 * SHARE_MAX + 4 * RETURN_MAX))) begin
        stages_sound = 1'b0;
      end
    end
  end

  // RETURNS, GAINS AND CHARGES IN FLIGHT
  // Each return passed on is followed with its entry and cycles through stage 1, the held terms
  // (stage 1 of the cycle before, on their way only in an apply cycle) and the step, so that the
  // returns on their way are tied to what their entries still owe. A step slot lives until the
  // next apply cycle has loaded the levels, and its entry can be freed and charged again by
  // then, so the slot keeps the carrier and share sum and marks an entry that was charged over.
  // Index 0 of a pair is the refund and 1 the skip.
  localparam int unsigned LAND_SLOTS = 4;  // fold refund, fold skip, stage-1 refund, stage-1 skip
  localparam int unsigned PICK_STEADY = 6;  // kept input cycles before a carrier is offered

  logic [NUM_CARRIERS-1:0][PICK_STEADY-1:0] kept_hist_q;  // bit i: kept i + 1 cycles ago

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_hist_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        kept_hist_q[c] <= {kept_hist_q[c][PICK_STEADY-2:0], kept[c]};
      end
    end
  end

  logic [1:0]                            flight_q;  // stage 1
  logic [1:0][ENTRY_W-1:0]               flight_entry_q;
  logic [1:0][ OWED_W-1:0]               flight_cycles_q;
  logic [1:0]                            fold_q;  // stage 1 of the cycle before
  logic [1:0][ENTRY_W-1:0]               fold_entry_q;
  logic [1:0][ OWED_W-1:0]               fold_cycles_q;
  logic [LAND_SLOTS-1:0]                 land_q;  // in the step or its pair sums
  logic [LAND_SLOTS-1:0]                 land_live_q;  // entry not charged again since
  logic [LAND_SLOTS-1:0][ENTRY_W-1:0]    land_entry_q;
  logic [LAND_SLOTS-1:0][ OWED_W-1:0]    land_cycles_q;
  logic [LAND_SLOTS-1:0][  IDX_W-1:0]    land_car_q;
  logic [LAND_SLOTS-1:0][  SUM_W-1:0]    land_sum_q;
  logic [3:0]                            charge_hist_q;  // charges of the last four cycles
  logic                                  charge_fold;  // a charge held in an apply cycle
  logic                                  charge_step_q;  // a charge in the step or its pair sums
  logic                                  gain_prev_q;
  logic                                  gain_fold_q;  // stage 1 of the cycle before
  logic [NUM_CARRIERS-1:0]               kept_fold_q;  // kept set of stage 1 of the cycle before
  logic [NUM_CARRIERS-1:0][7:0]          gain_fold_seen_q;  // stage-1 gains of the cycle before
  logic [NUM_CARRIERS-1:0]               kept_step_q;  // kept in both input cycles of the step
  logic [1:0]                            gain_step_q;  // gains folded into the step
  logic [1:0]                            taken;
  logic [1:0][ENTRY_W-1:0]               taken_entry;
  logic [1:0][ OWED_W-1:0]               taken_cycles;
  logic [LAND_SLOTS-1:0]                 land_d;
  logic [LAND_SLOTS-1:0][ENTRY_W-1:0]    land_entry_d;
  logic [LAND_SLOTS-1:0][ OWED_W-1:0]    land_cycles_d;

  assign charge_prev_q = charge_hist_q[0];
  assign charge_fold   = apply && charge_hist_q[1];

  always_comb begin
    taken        = {skip_taken, refund_taken};
    taken_entry  = {skip_entry_i, refund_entry_i};
    taken_cycles = {skip_cycles_i, refund_cycles};
    for (int unsigned r = 0; r < 2; r++) begin
      land_d[r] = fold_q[r] && !u_admit.stale_q[entry_car_q[fold_entry_q[r]]];
      land_entry_d[r] = fold_entry_q[r];
      land_cycles_d[r] = land_d[r] ? fold_cycles_q[r] : '0;
      land_d[r+2] = flight_q[r] && !u_admit.stale_q[entry_car_q[flight_entry_q[r]]];
      land_entry_d[r+2] = flight_entry_q[r];
      land_cycles_d[r+2] = land_d[r+2] ? flight_cycles_q[r] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q        <= '0;
      flight_entry_q  <= '0;
      flight_cycles_q <= '0;
      fold_q          <= '0;
      fold_entry_q    <= '0;
      fold_cycles_q   <= '0;
      land_q          <= '0;
      land_live_q     <= '0;
      land_entry_q    <= '0;
      land_cycles_q   <= '0;
      land_car_q      <= '0;
      land_sum_q      <= '0;
      charge_hist_q   <= '0;
      charge_step_q   <= 1'b0;
      gain_prev_q     <= 1'b0;
      gain_fold_q     <= 1'b0;
      kept_fold_q     <= '0;
      gain_fold_seen_q <= '0;
      kept_step_q     <= '0;
      gain_step_q     <= '0;
    end else begin
      charge_hist_q <= {charge_hist_q[2:0], charge_valid_i};
      gain_prev_q   <= gain_i;
      gain_fold_q   <= gain_prev_q;
      kept_fold_q   <= u_admit.term_kept_q;
      gain_fold_seen_q <= u_admit.term_gain_q;
      fold_q        <= flight_q;
      fold_entry_q  <= flight_entry_q;
      fold_cycles_q <= flight_cycles_q;
      for (int unsigned r = 0; r < 2; r++) begin
        flight_q[r]        <= taken[r];
        flight_entry_q[r]  <= taken_entry[r];
        flight_cycles_q[r] <= taken[r] ? taken_cycles[r] : '0;
      end

      if (!apply) begin
        for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
          if (charge_valid_i && (free_entry == land_entry_q[l])) begin
            land_live_q[l] <= 1'b0;
          end
        end
      end else begin
        charge_step_q <= charge_fold || charge_prev_q;
        kept_step_q   <= kept_fold_q & u_admit.term_kept_q;
        gain_step_q   <= 2'(gain_fold_q) + 2'(gain_prev_q);
        for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
          land_q[l]        <= land_d[l];
          land_live_q[l]   <= !(charge_valid_i && (free_entry == land_entry_d[l]));
          land_entry_q[l]  <= land_entry_d[l];
          land_cycles_q[l] <= land_cycles_d[l];
          land_car_q[l]    <= entry_car_q[land_entry_d[l]];
          land_sum_q[l]    <= entry_sum_q[land_entry_d[l]];
        end
      end
    end
  end

  // TERMS UNDER HELD SHARES
  // With the shares held every share sum and every return is within the sum of all shares,
  // a freed entry's sum included because a return can still land from it, and the gains of a
  // stage are the shares themselves.
  logic terms_held;

  always_comb begin
    automatic int unsigned all_shares = 0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      all_shares += int'(share_i[c]);
    end
    terms_held = ((u_admit.term_refund_q == '0) ||
                  (int'(u_admit.term_refund_amount_q) <= (COST - GRAM) * all_shares)) &&
                 ((u_admit.term_skip_q == '0) ||
                  (int'(u_admit.term_skip_amount_q) <= (COST - GRAM) * all_shares));
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (int'(entry_sum_q[e]) > all_shares) begin
        terms_held = 1'b0;
      end
    end
    for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
      if (int'(land_sum_q[l]) > all_shares) begin
        terms_held = 1'b0;
      end
    end
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (u_admit.term_gain_q[c] != (gain_prev_q ? share_i[c] : 8'd0)) begin
        terms_held = 1'b0;
      end
      if (gain_fold_seen_q[c] != (gain_fold_q ? share_i[c] : 8'd0)) begin
        terms_held = 1'b0;
      end
    end
  end

  logic returns_tied;

  always_comb begin
    automatic logic [NUM_CARRIERS-1:0] refund_car = '0;
    automatic logic [NUM_CARRIERS-1:0] skip_car = '0;
    automatic logic [1:0][REFUND_W-1:0] term_amount = {u_admit.term_skip_amount_q,
                                                       u_admit.term_refund_amount_q};
    automatic logic [NUM_CARRIERS-1:0] fold_refund_car = '0;
    automatic logic [NUM_CARRIERS-1:0] fold_skip_car = '0;
    automatic logic [1:0][REFUND_W-1:0] fold_amount = {u_admit.fold_skip_amount_q,
                                                       u_admit.fold_refund_amount_q};
    if (flight_q[0]) refund_car[entry_car_q[flight_entry_q[0]]] = 1'b1;
    if (flight_q[1]) skip_car[entry_car_q[flight_entry_q[1]]] = 1'b1;
    if (fold_q[0]) fold_refund_car[entry_car_q[fold_entry_q[0]]] = 1'b1;
    if (fold_q[1]) fold_skip_car[entry_car_q[fold_entry_q[1]]] = 1'b1;

    // stage 1 and the held terms against the unit's
    returns_tied = (u_admit.term_refund_q == refund_car) && (u_admit.term_skip_q == skip_car) &&
                   (u_admit.fold_refund_q == fold_refund_car) &&
                   (u_admit.fold_skip_q == fold_skip_car);
    for (int unsigned r = 0; r < 2; r++) begin
      if (flight_q[r] && (!entry_valid_q[flight_entry_q[r]] || (flight_cycles_q[r] == '0) ||
          (term_amount[r] != REFUND_W'(flight_cycles_q[r]) *
                             REFUND_W'(entry_sum_q[flight_entry_q[r]]))))
        returns_tied = 1'b0;
      if (!flight_q[r] && (flight_cycles_q[r] != '0)) returns_tied = 1'b0;
      if (!fold_q[r] && (fold_cycles_q[r] != '0)) returns_tied = 1'b0;
      if (fold_q[r] && ((fold_cycles_q[r] == '0) ||
          (fold_amount[r] != REFUND_W'(fold_cycles_q[r]) * REFUND_W'(entry_sum_q[fold_entry_q[r]]))))
        returns_tied = 1'b0;
    end
    for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
      if (!land_q[l] && (land_cycles_q[l] != '0)) returns_tied = 1'b0;
      if (land_q[l] && land_live_q[l] && ((land_car_q[l] != entry_car_q[land_entry_q[l]]) ||
          (land_sum_q[l] != entry_sum_q[land_entry_q[l]])))
        returns_tied = 1'b0;
    end

    // the held gain less charge, where a held charge is the newest entry's
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (int'(gain_fold_seen_q[c]) > SHARE_MAX) returns_tied = 1'b0;
      if (int'($signed(u_admit.fold_net_q[c])) != int'(gain_fold_seen_q[c]) -
          ((charge_hist_q[1] && (entry_car_q[newest_q] == IDX_W'(c))) ?
           COST * int'(entry_sum_q[newest_q]) : 0))
        returns_tied = 1'b0;
    end

    // one charge at a time on its way, of the newest entry, which still owes cycles in stage 1
    if ((u_admit.term_charge_q != '0) != charge_prev_q) returns_tied = 1'b0;
    if (charge_prev_q && (!entry_valid_q[newest_q] || !u_admit.term_charge_q[entry_car_q[newest_q]] ||
        (int'(entry_owed_q[newest_q]) != COST) || (int'(entry_gram_q[newest_q]) != GRAM) ||
        entry_decided_q[newest_q]))
      returns_tied = 1'b0;
    if (charge_step_q != ((!apply && charge_hist_q[1]) || charge_hist_q[2] ||
                          (apply && charge_hist_q[3])))
      returns_tied = 1'b0;
    if ((charge_hist_q & (charge_hist_q - 1'b1)) != '0) returns_tied = 1'b0;
    if ((u_admit.charge_last_q != charge_hist_q) ||
        (u_admit.pick_valid_q && (charge_hist_q != '0)))
      returns_tied = 1'b0;

    // A charge of a steady carrier on its way keeps the history of its pick, and a carrier kept
    // in both input cycles of the step of the last select is in the kept set after it.
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      automatic logic newest_c = (entry_car_q[newest_q] == IDX_W'(c));
      if (u_admit.term_charge_steady_q[c] &&
          (!charge_prev_q || !newest_c || (kept_hist_q[c][PICK_STEADY-1:1] != '1)))
        returns_tied = 1'b0;
      if (u_admit.fold_charge_q[c] && (!charge_hist_q[1] || !newest_c ||
          (kept_hist_q[c][PICK_STEADY-1:2] != '1)))
        returns_tied = 1'b0;
      if (u_admit.step_charged_q[c] && (!charge_step_q || !newest_c ||
          (!apply && (kept_hist_q[c][PICK_STEADY-1:3] != '1)) ||
          (apply && (kept_hist_q[c][PICK_STEADY-1:4] != '1))))
        returns_tied = 1'b0;
      if ((u_admit.kept_last_q[c] != kept_hist_q[c][PICK_STEADY-2:0]) ||
          (u_admit.term_kept_q[c] != kept_hist_q[c][0]) ||
          (u_admit.fold_kept_q[c] != kept_hist_q[c][1]) ||
          (u_admit.step_kept_q[c] != (apply ? kept_hist_q[c][3] && kept_hist_q[c][2] :
                                               kept_hist_q[c][2] && kept_hist_q[c][1])))
        returns_tied = 1'b0;
      if (!apply && kept_hist_q[c][4] && kept_hist_q[c][3] && !u_admit.kept_q[c])
        returns_tied = 1'b0;
      if (apply && kept_hist_q[c][3] && kept_hist_q[c][2] && !u_admit.select_kept_q[c])
        returns_tied = 1'b0;
    end

    // an entry's owed cycles and its returns on their way are within its cost
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      automatic int unsigned flying = 0;
      for (int unsigned r = 0; r < 2; r++) begin
        if (flight_q[r] && (flight_entry_q[r] == ENTRY_W'(e))) flying += int'(flight_cycles_q[r]);
        if (apply && fold_q[r] && (fold_entry_q[r] == ENTRY_W'(e)))
          flying += int'(fold_cycles_q[r]);
      end
      for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
        if (land_q[l] && land_live_q[l] && (land_entry_q[l] == ENTRY_W'(e)))
          flying += int'(land_cycles_q[l]);
      end
      if (entry_valid_q[e] ?
          (int'(entry_owed_q[e]) - int'(entry_gram_q[e]) + flying > int'(COST - GRAM)) :
          (flying > int'(COST - GRAM)))
        returns_tied = 1'b0;
    end
    for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
      if (int'(land_cycles_q[l]) > int'(COST - GRAM)) returns_tied = 1'b0;
    end
  end

  // the steps are the gains, the landing returns and the charge, with the shares held
  logic steps_tied;

  always_comb begin
    steps_tied = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      automatic int step = int'(gain_step_q) * int'(share_i[c]);
      for (int unsigned l = 0; l < LAND_SLOTS; l++) begin
        if (land_q[l] && (land_car_q[l] == IDX_W'(c)))
          step += int'(land_cycles_q[l]) * int'(land_sum_q[l]);
      end
      if (charge_step_q && (entry_car_q[newest_q] == IDX_W'(c)))
        step -= COST * int'(entry_sum_q[newest_q]);
      if (int'($signed(u_admit.step_q[c])) != step) steps_tied = 1'b0;
    end
  end

  // pair registers of stage 1 against the terms they pair
  logic pairs_tied;

  always_comb begin
    pairs_tied = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (u_admit.term_charge_steady_q[c] !=
          (u_admit.term_charge_q[c] && (kept_hist_q[c][PICK_STEADY-1:1] == '1)))
        pairs_tied = 1'b0;
      for (int unsigned k = c + 1; k < NUM_CARRIERS; k++) begin
        if (u_admit.term_gain_diff_q[c][k] !=
            (9'(u_admit.term_gain_q[c]) - 9'(u_admit.term_gain_q[k])))
          pairs_tied = 1'b0;
        if (u_admit.term_charge_diff_q[c][k] !=
            (u_admit.term_charge_q[k] ? u_admit.term_cost_q :
             u_admit.term_charge_q[c] ? ~u_admit.term_cost_q : '0))
          pairs_tied = 1'b0;
      end
    end
  end

  // PAIR POTENTIAL
  // For a carrier a that is kept and backlogged in both stages and a kept carrier b: the level
  // difference, the difference of the steps on their way, and the most that the owed cycles of
  // the entries can still add. An owed cycle adds s_a - s_b when it issues. A cycle after the
  // Gram pass can instead be returned, which adds the share sum of its entry to a or takes it
  // from b if the entry is theirs and current, and adds nothing otherwise. Only a charge of b
  // raises the potential, and b is picked only when its level is no lower or a is not
  // backlogged. In the second case a is held below b or leaves, and the pair is checked again
  // only when a has been backlogged through every stage.
  localparam longint PAIR_LIMIT = longint'(COST) * longint'(SHARE_SUM_MAX + SHARE_MAX) +
      longint'(IN_FLIGHT) * longint'(COST) * longint'(SHARE_SUM_MAX) + 4 * longint'(SHARE_MAX);

  pot_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_potential;
  pot_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pending_diff;  // levels with every step on its way
  logic [NUM_CARRIERS-1:0]                   pair_kept;  // kept and backlogged in every stage
  logic                                      pair_bounded;

  always_comb begin
    for (int unsigned a = 0; a < NUM_CARRIERS; a++) begin
      for (int unsigned b = 0; b < NUM_CARRIERS; b++) begin
        pending_diff[a][b] = pot_t'(next_level[a]) - pot_t'(next_level[b]) + pending_step[a] -
            pending_step[b];
      end
    end
  end

  always_comb begin
    pair_kept    = next_kept & u_admit.step_kept_q & kept_step_q & u_admit.term_kept_q &
                   (apply ? kept_fold_q : '1);
    pair_bounded = 1'b1;
    for (int unsigned a = 0; a < NUM_CARRIERS; a++) begin
      for (int unsigned b = 0; b < NUM_CARRIERS; b++) begin
        automatic pot_t rate = pot_t'(share_i[a]) - pot_t'(share_i[b]);
        pair_potential[a][b] = pending_diff[a][b];
        for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
          automatic pot_t returned = '0;  // what a returned cycle of the entry adds
          if (entry_current_q[e] && (entry_car_q[e] == IDX_W'(a))) begin
            returned = pot_t'(entry_sum_q[e]);
          end else if (entry_current_q[e] && (entry_car_q[e] == IDX_W'(b))) begin
            returned = -pot_t'(entry_sum_q[e]);
          end
          if (entry_valid_q[e]) begin
            pair_potential[a][b] = pair_potential[a][b] + pot_t'(entry_gram_q[e]) * rate +
                (pot_t'(entry_owed_q[e]) - pot_t'(entry_gram_q[e])) *
                ((returned > rate) ? returned : rate);
          end
        end
        if ((a != b) && pair_kept[a] && next_kept[b] &&
            (longint'(pair_potential[a][b]) > PAIR_LIMIT)) begin
          pair_bounded = 1'b0;
        end
      end
    end
  end

  // BOUND INVARIANTS
  // The pair potential also holds for a carrier that is backlogged in the update but whose
  // backlog ended in stage 1, because every charge of the other carrier on its way was picked
  // while the carrier was still a candidate. One charge more is allowed in the update that
  // holds or clears a carrier that left the backlog. Against the carrier of an offered pick the
  // potential leaves room for that charge, because the pick saw no lower level and nothing but
  // owed cycles and gains is on its way then.
  localparam longint REST_LIMIT = longint'(IN_FLIGHT) * longint'(COST) * longint'(SHARE_SUM_MAX) +
      4 * longint'(SHARE_MAX);
  localparam longint LEAVE_LIMIT = PAIR_LIMIT + longint'(COST) * longint'(SHARE_SUM_MAX + SHARE_MAX);

  logic [NUM_CARRIERS-1:0] updated_backlogged_q;  // backlogged in the last update
  logic [NUM_CARRIERS-1:0] updated_held_q;  // held in the last update
  logic                    order_sound;
  logic                    rest_bounded;
  logic                    tier_bounded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updated_backlogged_q <= '0;
      updated_held_q       <= '0;
    end else if (!apply) begin
      updated_backlogged_q <= u_admit.backlogged;
      updated_held_q       <= u_admit.held;
    end
  end

  // stage bits, charge timing and the outcome of the last update
  always_comb begin
    automatic logic [NUM_CARRIERS-1:0] weighted = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      weighted[c] = (share_i[c] != '0);
    end
    order_sound = ((u_admit.term_kept_q & ~u_admit.term_weighted_q) == '0) &&
                  ((u_admit.fold_kept_q & ~u_admit.fold_weighted_q) == '0) &&
                  (u_admit.fold_kept_q == kept_fold_q) &&
                  ((u_admit.step_kept_q & ~u_admit.step_weighted_q) == '0) &&
                  (u_admit.charge_last_q == charge_hist_q) &&
                  (!u_admit.pick_valid_q || (u_admit.charge_last_q == '0)) &&
                  (((updated_backlogged_q | updated_held_q) & ~next_kept) == '0) &&
                  ((updated_backlogged_q & updated_held_q) == '0);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (next_kept[c] && !updated_backlogged_q[c] && !updated_held_q[c] &&
          (next_level[c] != '0))
        order_sound = 1'b0;
    end
    if (steady && (((u_admit.term_weighted_q | u_admit.step_weighted_q | u_admit.kept_q |
                     next_kept) & ~weighted) != '0))
      order_sound = 1'b0;
  end

  // potential limits by the stage of the carrier
  always_comb begin
    rest_bounded = 1'b1;
    tier_bounded = 1'b1;
    for (int unsigned a = 0; a < NUM_CARRIERS; a++) begin
      for (int unsigned b = 0; b < NUM_CARRIERS; b++) begin
        automatic longint potential = longint'(pair_potential[a][b]);
        automatic longint rest = potential - longint'(next_level[a]) + longint'(next_level[b]);
        automatic logic both = (a != b) && next_kept[a] && next_kept[b];
        if ((a != b) && steady && !charge_prev_q && !charge_fold && !charge_step_q &&
            (rest > REST_LIMIT))
          rest_bounded = 1'b0;
        if (both && steady && u_admit.step_kept_q[a] && (potential > PAIR_LIMIT))
          tier_bounded = 1'b0;
        if (both && steady && !u_admit.step_kept_q[a] && updated_backlogged_q[a] &&
            (potential > LEAVE_LIMIT))
          tier_bounded = 1'b0;
        if (both && steady && u_admit.pick_valid_q && (u_admit.pick_idx_q == IDX_W'(b)) &&
            (kept_hist_q[a] == '1) && (potential > REST_LIMIT))
          tier_bounded = 1'b0;
        if ((a != b) && updated_held_q[a] && updated_backlogged_q[b] &&
            (next_level[a] >= next_level[b]))
          tier_bounded = 1'b0;
      end
    end
  end

  // WAIT FOR SERVICE
  // A carrier that stays kept counts the admissions of the others since its own last
  // admission. With two carriers the count is tied to the wait potential of the other carrier
  // k over the waiting carrier c (below), which every admission of k lowers by a fixed
  // decrement and nothing else raises while c waits. k is picked only when its level is no
  // lower than c's, so the potential is above the negated rest of the pair at each admission
  // of k, and the count stays within the wait limit below.
  // For three carriers no pair potential falls at every admission of another carrier, because
  // an admission of a third carrier raises the potential of a larger share over c.
  localparam int unsigned WAIT_W = $clog2(NUM_CARRIERS * (BOUND + longint'(IN_FLIGHT) + 2) + 1);

  logic [NUM_CARRIERS-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_CARRIERS-1:0]             wait_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (!kept[c] || !shares_held || (charge_valid_i && (pick_idx == IDX_W'(c)))) begin
          wait_q[c] <= '0;
        end else if (charge_valid_i && (wait_q[c] != '1)) begin
          wait_q[c] <= wait_q[c] + WAIT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      automatic longint unsigned share = longint'(share_i[c]);
      automatic
      longint unsigned
      limit = (longint'(NUM_CARRIERS) - 1) *
          (BOUND + (longint'(IN_FLIGHT) + 2) * longint'(GRAM) * share);
      wait_ok[c] = !held_q || (share == 0) ||
          ((longint'(wait_q[c]) * longint'(GRAM) * share) <= limit);
    end
  end

  // Wait potential of k over c: the level difference, k's returns and both charges on their
  // way, and every gain on its way and every owed cycle at no less than s_k - s_c or zero.
  // c's own returns on their way are left out. A carrier alone is held at the floor, and one
  // outside the kept set drops its terms, so no term lands as more than it is counted here. A
  // charge of k lowers it by G x (S_e - max(s_k - s_c, 0)), at least G x (s_c + min(s_k, s_c)).
  localparam longint WAIT_LIMIT = PAIR_LIMIT + longint'(IN_FLIGHT) * longint'(COST) *
                                  longint'(SHARE_MAX);

  pot_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] wait_potential;
  logic                                      wait_tied;

  always_comb begin
    wait_tied = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        automatic pot_t rate = pot_t'(share_i[k]) - pot_t'(share_i[c]);
        automatic pot_t floor_rate = (rate > 0) ? rate : '0;
        automatic longint decrement = longint'(GRAM) * (longint'(share_i[c]) +
            ((share_i[k] < share_i[c]) ? longint'(share_i[k]) : longint'(share_i[c])));
        automatic pot_t newest_charge = (entry_car_q[newest_q] == IDX_W'(c)) ?
            pot_t'(COST) * pot_t'(entry_sum_q[newest_q]) : '0;
        // c's own gains and returns on their way are left out, and k's gains count at the rate
        wait_potential[k][c] = pot_t'(next_level[k]) - pot_t'(next_level[c]) -
            pot_t'($signed(u_admit.term_down[k])) + pot_t'($signed(u_admit.term_down[c])) +
            pot_t'(gain_prev_q) * floor_rate;
        if (apply) begin
          wait_potential[k][c] = wait_potential[k][c] + pot_t'($signed(u_admit.fold_net_q[k])) -
              pot_t'(gain_fold_seen_q[k]) + pot_t'($signed(u_admit.return_kept[k])) +
              (charge_hist_q[1] ? newest_charge : '0) + pot_t'(gain_fold_q) * floor_rate;
        end else begin
          wait_potential[k][c] = wait_potential[k][c] + pot_t'($signed(u_admit.step_q[k])) -
              pot_t'(gain_step_q) * pot_t'(share_i[k]) + (charge_step_q ? newest_charge : '0) +
              pot_t'($signed(u_admit.term_up[k])) - pot_t'(u_admit.term_gain_q[k]) +
              pot_t'(gain_step_q) * floor_rate;
        end
        for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
          automatic pot_t returned = '0;
          if (entry_current_q[e] && (entry_car_q[e] == IDX_W'(k))) begin
            returned = pot_t'(entry_sum_q[e]);
          end else if (entry_current_q[e] && (entry_car_q[e] == IDX_W'(c))) begin
            returned = -pot_t'(entry_sum_q[e]);
          end
          if (entry_valid_q[e]) begin
            wait_potential[k][c] = wait_potential[k][c] + pot_t'(entry_gram_q[e]) * floor_rate +
                (pot_t'(entry_owed_q[e]) - pot_t'(entry_gram_q[e])) *
                ((returned > floor_rate) ? returned : floor_rate);
          end
        end
        if ((NUM_CARRIERS == 2) && (k != c) && steady && (wait_q[c] != '0) &&
            (longint'(wait_potential[k][c]) + decrement * longint'(wait_q[c]) > WAIT_LIMIT))
          wait_tied = 1'b0;

        // the offered pick was kept in its own cycle whenever any carrier was
        if (u_admit.pick_valid_q && (u_admit.term_kept_q != '0) &&
            !u_admit.term_kept_q[u_admit.pick_idx_q])
          wait_tied = 1'b0;

        // after a second admission past it the waiting carrier is kept in every stage
        if ((NUM_CARRIERS == 2) && (k != c) && (int'(wait_q[c]) > 1) &&
            !(next_kept[c] && u_admit.step_kept_q[c] && u_admit.term_kept_q[c]))
          wait_tied = 1'b0;

        // a carrier without a share is admitted past a kept one only on a pick made before it
        if ((NUM_CARRIERS == 2) && (k != c) && steady && (share_i[k] == '0) &&
            (int'(wait_q[c]) > 1))
          wait_tied = 1'b0;
      end
    end
  end

  // SERVICE WINDOW
  // One window of WINDOW admissions opens at an admission chosen by window_start_i. Each
  // carrier that stays kept from the first admission of the window to the last, and whose
  // share is not above that of any other carrier with a nonzero share, is checked at the last
  // one: its own issue cycles between the two, with one subband and its own product passes
  // still owed at the last admission on top, against its share of every issue cycle between
  // the two.
  localparam int unsigned LATE = EXACT ? 1 : P_STEPS;  // cycles of a pass that issues last
  localparam int unsigned CYCLES_W = $clog2((WINDOW + IN_FLIGHT) * COST + 1) + 1;
  localparam int unsigned FAIR_W = CYCLES_W + $clog2(SHARE_SUM_MAX + 1) + 2;

  logic                                          window_open_q;
  logic                                          window_done_q;
  logic [    $clog2(WINDOW + 1)-1:0]             window_count_q;
  logic [          NUM_CARRIERS-1:0]             window_set_q;  // kept since the window opened
  logic [              CYCLES_W-1:0]             window_total_q;  // issue cycles in the window
  logic [          NUM_CARRIERS-1:0][CYCLES_W-1:0] window_own_q;
  logic                                          window_first;
  logic                                          window_inside;
  logic                                          window_checked;
  logic                                          window_fair;
  logic [          NUM_CARRIERS-1:0]             window_set;
  logic [          NUM_CARRIERS-1:0]             window_carrier_fair;
  logic [          NUM_CARRIERS-1:0]             window_smallest;  // checked for its share
  logic [          NUM_CARRIERS-1:0]             window_carrier_bounded;
  logic                                          window_bounded;
  logic [          NUM_CARRIERS-1:0][CYCLES_W-1:0] window_owed;  // own cycles still owed
  logic [              CYCLES_W-1:0]             window_total;
  logic [          NUM_CARRIERS-1:0][CYCLES_W-1:0] window_own;
  logic [          NUM_CARRIERS-1:0][CYCLES_W-1:0] window_late;  // own product passes owed
  logic [                FAIR_W-1:0]             share_all;

  always_comb begin
    window_first   = charge_valid_i && !window_open_q && !window_done_q && window_start_i;
    window_take    = charge_valid_i && (window_open_q || window_first);
    window_inside  = window_open_q || window_first;
    window_checked = window_take && (window_count_q == ($bits(window_count_q))'(WINDOW - 1));
    window_set     = (window_first ? kept : (window_set_q & kept)) & {NUM_CARRIERS{shares_held}};

    window_total = window_total_q + CYCLES_W'(gain_i && window_inside);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      window_own[c] = window_own_q[c] +
          CYCLES_W'(gain_i && window_inside && (entry_car_q[gain_entry_i] == IDX_W'(c)));
      window_late[c] = (charge_valid_i && (pick_idx == IDX_W'(c))) ? CYCLES_W'(LATE) : '0;
      window_owed[c] = (charge_valid_i && (pick_idx == IDX_W'(c))) ? CYCLES_W'(COST) : '0;
      for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
        if (entry_valid_q[e] && (entry_car_q[e] == IDX_W'(c))) begin
          window_late[c] = window_late[c] +
              ((int'(entry_owed_q[e]) < LATE) ? CYCLES_W'(entry_owed_q[e]) : CYCLES_W'(LATE));
          window_owed[c] = window_owed[c] + CYCLES_W'(entry_owed_q[e]);
        end
      end
    end

    share_all = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      share_all = share_all + FAIR_W'(share_i[c]);
    end

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      window_smallest[c] = 1'b1;
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if ((k != c) && (share_i[k] != '0) && (share_i[k] < share_i[c])) begin
          window_smallest[c] = 1'b0;
        end
      end
    end

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      window_carrier_fair[c] = !window_set[c] || !window_smallest[c] ||
          ((share_all * (FAIR_W'(window_own[c]) + FAIR_W'(COST) + FAIR_W'(window_late[c]))) >=
           (FAIR_W'(share_i[c]) * FAIR_W'(window_total)));
    end
    window_fair = (window_carrier_fair == '1);

    // any share: one subband scaled by 2 - s/S_all, and every own cycle still owed
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      window_carrier_bounded[c] = !window_set[c] ||
          ((share_all * (FAIR_W'(window_own[c]) + FAIR_W'(window_owed[c])) +
            (FAIR_W'(2) * share_all - FAIR_W'(share_i[c])) * FAIR_W'(COST)) >=
           (FAIR_W'(share_i[c]) * FAIR_W'(window_total)));
    end
    window_bounded = (window_carrier_bounded == '1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q  <= 1'b0;
      window_done_q  <= 1'b0;
      window_count_q <= '0;
      window_set_q   <= '0;
      window_total_q <= '0;
      window_own_q   <= '0;
    end else begin
      if (window_take) begin
        window_open_q  <= !window_checked;
        window_done_q  <= window_checked;
        window_count_q <= window_count_q + 1'b1;
      end
      if (window_inside) begin
        window_set_q   <= window_set;
        window_total_q <= window_total;
        window_own_q   <= window_own;
      end
    end
  end

  // WINDOW COUNTS
  // The counts are empty before the window opens, the carriers' own cycles add up to the
  // total, and the cycles issued in the window and those still owed are within the cost of
  // the admissions since it opened and the entries that were live then.
  logic window_counted;

  always_comb begin
    automatic int unsigned own_sum = 0;
    automatic int unsigned owed_sum = 0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      own_sum += int'(window_own_q[c]);
    end
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      owed_sum += int'(entry_owed_q[e]);
    end
    window_counted = (own_sum == int'(window_total_q)) && !(window_open_q && window_done_q);
    if (!window_open_q && !window_done_q &&
        ((window_count_q != '0) || (window_total_q != '0) || (window_set_q != '0) ||
         (entry_window_q != '0)))
      window_counted = 1'b0;
    if (window_open_q && ((window_count_q == '0) || (int'(window_count_q) >= WINDOW) ||
        (int'(window_total_q) + owed_sum > COST * (int'(window_count_q) + IN_FLIGHT - 1)) ||
        ((window_set_q & ~u_admit.term_kept_q) != '0)))
      window_counted = 1'b0;
    if (window_done_q && (int'(window_count_q) != WINDOW)) window_counted = 1'b0;
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (entry_window_q[e] && !entry_valid_q[e]) window_counted = 1'b0;
    end
  end

  // CHECKS
`ifdef FORMAL
`ifdef BZF_FV_FREE_START
  // The bounded checks from a free start take any state that the assumed invariants allow,
  // with the shares held, no window opened and no carrier waiting, and never reset.
  logic free_first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    free_first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni);
    if (free_first_q) begin
      assume (!window_open_q && !window_done_q && (wait_q == '0) && held_q && shares_seen_q);
    end
  end
`endif
  r_rules_kept :
  assume property (@(posedge clk_i) !rst_ni || rules_kept);
  if (STABLE_SHARES) begin : g_stable_shares
    r_shares_held :
    assume property (@(posedge clk_i) !rst_ni || shares_held);
  end
  f_entries_sound :
  assert property (@(posedge clk_i) !rst_ni || entries_sound);
  f_stages_sound :
  assert property (@(posedge clk_i) !rst_ni || stages_sound);
  f_terms_held :
  assert property (@(posedge clk_i) !rst_ni || !steady || terms_held);
  f_returns_tied :
  assert property (@(posedge clk_i) !rst_ni || returns_tied);
  f_steps_tied :
  assert property (@(posedge clk_i) !rst_ni || !steady || steps_tied);
  f_pairs_tied :
  assert property (@(posedge clk_i) !rst_ni || pairs_tied);
  f_window_counted :
  assert property (@(posedge clk_i) !rst_ni || window_counted);
  f_order_sound :
  assert property (@(posedge clk_i) !rst_ni || order_sound);
  if (NUM_CARRIERS == 2) begin : g_tier_bounded
    f_rest_bounded :
    assert property (@(posedge clk_i) !rst_ni || rest_bounded);
    f_tier_bounded :
    assert property (@(posedge clk_i) !rst_ni || tier_bounded);
  end
  f_pair_bounded :
  assert property (@(posedge clk_i) !rst_ni || !steady || pair_bounded);
  f_level_bounded :
  assert property (@(posedge clk_i) !rst_ni || !held_q || level_bounded);
  f_wait_tied :
  assert property (@(posedge clk_i) !rst_ni || wait_tied);
  f_service_wait :
  assert property (@(posedge clk_i) !rst_ni || (wait_ok == '1));
  f_service_window :
  assert property (@(posedge clk_i) !rst_ni || !window_checked || window_fair);
  f_share_window :
  assert property (@(posedge clk_i) !rst_ni || !window_checked || window_bounded);
  f_window_reached :
  cover property (@(posedge clk_i) rst_ni && window_checked && (window_set != '0));
`else
  a_rule_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_share)
  else $error("stimulus breaks the share rule of the admission model");
  a_rule_charge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_charge)
  else $error("stimulus breaks the charge rule of the admission model");
  a_rule_gain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_gain)
  else $error("stimulus breaks the gain rule of the admission model");
  a_rule_refund :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_refund)
  else $error("stimulus breaks the refund rule of the admission model");
  a_rule_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_skip)
  else $error("stimulus breaks the skip rule of the admission model");
  a_rule_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_drop)
  else $error("stimulus breaks the drop rule of the admission model");
  a_entries_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_sound)
  else $error("an entry of the admission model is out of its range");
  a_stages_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_sound)
  else $error("a registered term of the unit is out of its range");
  a_returns_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) returns_tied)
  else $error("a return or charge on its way does not match its entry");
  a_terms_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady |-> terms_held)
  else $error("a share sum, return or gain passed the held shares");
  a_steps_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady |-> steps_tied)
  else $error("a stage-2 step differs from its gain, returns and charge");
  a_pairs_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pairs_tied)
  else $error("a pair register of stage 1 differs from the terms it pairs");
  a_window_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_counted)
  else $error("the counts of the service window do not match the entries");
  a_order_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_sound)
  else $error("a stage bit, the charge timing or the last update's outcome is inconsistent");
  if (NUM_CARRIERS == 2) begin : g_tier_bounded
    a_rest_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rest_bounded)
    else $error("the owed cycles and terms on their way passed their limit");
    a_tier_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tier_bounded)
    else $error("a pair potential passed the limit of its carrier's stage");
  end
  a_pair_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady |-> pair_bounded)
  else $error("a pair potential passed its limit with the shares held");
  a_level_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> level_bounded)
  else $error("a level passed the bound with the shares held");
  a_wait_tied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_tied)
  else $error("a wait count and its wait potential passed their limit");
  a_service_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wait_ok == '1))
  else $error("a kept carrier waited past its admission limit");
  a_service_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_checked |-> window_fair)
  else $error("a carrier got less than its share of a service window");
  a_share_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_checked |-> window_bounded)
  else $error("a carrier got less than the window of the rule for its share");
`endif

endmodule
