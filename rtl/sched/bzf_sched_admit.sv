// Weighted deficit selection of the next carrier for one shared resource.
module bzf_sched_admit #(
  parameter int unsigned NUM_CARRIERS = 4,
  parameter int unsigned COST = 584,  // charge per unit of kept share
  parameter int unsigned IN_FLIGHT = 16,  // subbands that can hold charged work at once
  parameter int unsigned REFUND_W = 24,
  parameter int unsigned EPOCH_W = 4,
  parameter int unsigned SHARE_MAX = 255,  // largest share that is ever written
  localparam int unsigned IDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
  localparam int unsigned SUM_W = $clog2(NUM_CARRIERS * 255 + 1),
  localparam int unsigned SHARE_SUM_MAX = NUM_CARRIERS * SHARE_MAX,
  localparam longint unsigned BOUND = longint'(NUM_CARRIERS) * longint'(NUM_CARRIERS) *
                                      (longint'(IN_FLIGHT) + 2) * longint'(COST) *
                                      longint'(SHARE_MAX),
  localparam int unsigned LEVEL_W = $clog2(BOUND + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [NUM_CARRIERS-1:0] backlog_i,
  input logic [NUM_CARRIERS-1:0][7:0] share_i,
  input logic gain_i,
  input logic charge_valid_i,
  input logic [IDX_W-1:0] charge_idx_i,
  input logic refund_valid_i,
  input logic [IDX_W-1:0] refund_idx_i,
  input logic [REFUND_W-1:0] refund_i,
  input logic [EPOCH_W-1:0] refund_epoch_i,  // epoch of the refunded charge
  input logic skip_valid_i,  // a charged pass that is never issued
  input logic [IDX_W-1:0] skip_idx_i,
  input logic [REFUND_W-1:0] skip_i,
  input logic [EPOCH_W-1:0] skip_epoch_i,
  output logic pick_valid_o,
  output logic [IDX_W-1:0] pick_idx_o,
  output logic [SUM_W-1:0] share_sum_o,  // kept shares behind a charge
  output logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_o  // counts the clears of each level
);

  `include "bzf_assert.svh"

  localparam int unsigned CHARGE_W = $clog2(COST * SHARE_SUM_MAX + 1);
  localparam int unsigned UP_W = ((REFUND_W > 8) ? REFUND_W : 8) + 3;  // two cycles of terms
  localparam int unsigned DOWN_W = CHARGE_W + 1;
  localparam int unsigned STEP_W = ((DOWN_W > UP_W) ? DOWN_W : UP_W) + 1;
  localparam int unsigned DIFF_W = STEP_W + 1;
  localparam int unsigned PAIR_W = ((LEVEL_W + 1 > DIFF_W) ? LEVEL_W + 1 : DIFF_W) + 1;
  localparam int unsigned CHARGE_SETTLE = 4;  // cycles after a charge without a pick

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [LEVEL_W:0] level_diff_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PAIR_W-1:0] pair_t;

  localparam level_t CAP = '1;

  // KEPT SET AND SHARE SUM
  // A carrier is kept while it is backlogged with a nonzero share. A share write restarts
  // nothing: gains take the new share from the write on, and a charge keeps the sum of its own
  // cycle, which the context stores for the returns.
  logic [NUM_CARRIERS-1:0] kept;
  logic [       SUM_W-1:0] share_sum;

  always_comb begin
    share_sum = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      kept[c] = backlog_i[c] && (share_i[c] != '0);
      if (kept[c]) begin
        share_sum = share_sum + SUM_W'(share_i[c]);
      end
    end
  end

  assign share_sum_o = share_sum;

  // CHARGE
  // The charge is summed from the shares themselves, not from the share sum. The cost of each
  // share is formed in carry-save form from the share register alone, the backlog masks it, and
  // a tree of 4:2 compressors and one final add sum the carriers. The sums wrap at CHARGE_W bits,
  // which the charge never reaches.
  localparam int unsigned COST_BITS = $clog2(COST + 1);
  localparam int unsigned TREE_LEVELS = $clog2(NUM_CARRIERS);
  localparam int unsigned TREE_LEAVES = 1 << TREE_LEVELS;

  function automatic logic [CHARGE_W-1:0] majority(
      logic [CHARGE_W-1:0] first, logic [CHARGE_W-1:0] second, logic [CHARGE_W-1:0] third);
    return (first & second) | (first & third) | (second & third);
  endfunction

  logic [NUM_CARRIERS-1:0][CHARGE_W-1:0] cost_sum;
  logic [NUM_CARRIERS-1:0][CHARGE_W-1:0] cost_carry;
  logic [    CHARGE_W-1:0]               cost_addend;
  logic [    CHARGE_W-1:0]               cost_next;

  // cost of each share
  always_comb begin
    cost_addend = '0;
    cost_next   = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      cost_sum[c]   = '0;
      cost_carry[c] = '0;
      for (int unsigned b = 0; b < COST_BITS; b++) begin
        if (COST[b]) begin
          cost_addend   = CHARGE_W'(share_i[c]) << b;
          cost_next     = cost_sum[c] ^ cost_carry[c] ^ cost_addend;
          cost_carry[c] = majority(cost_sum[c], cost_carry[c], cost_addend) << 1;
          cost_sum[c]   = cost_next;
        end
      end
    end
  end

  logic [TREE_LEVELS:0][TREE_LEAVES-1:0][CHARGE_W-1:0] tree_sum;
  logic [TREE_LEVELS:0][TREE_LEAVES-1:0][CHARGE_W-1:0] tree_carry;
  logic [ CHARGE_W-1:0]                                tree_first_sum;
  logic [ CHARGE_W-1:0]                                tree_first_carry;
  logic [ CHARGE_W-1:0]                                charge;

  // backlog mask and carrier tree
  always_comb begin
    tree_sum         = '0;
    tree_carry       = '0;
    tree_first_sum   = '0;
    tree_first_carry = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      tree_sum[0][c]   = backlog_i[c] ? cost_sum[c] : '0;
      tree_carry[0][c] = backlog_i[c] ? cost_carry[c] : '0;
    end
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned node = 0; node < (TREE_LEAVES >> (level + 1)); node++) begin
        tree_first_sum = tree_sum[level][2*node] ^ tree_carry[level][2*node] ^
                         tree_sum[level][2*node+1];
        tree_first_carry = majority(tree_sum[level][2*node], tree_carry[level][2*node],
                                    tree_sum[level][2*node+1]) << 1;
        tree_sum[level+1][node] = tree_first_sum ^ tree_first_carry ^ tree_carry[level][2*node+1];
        tree_carry[level+1][node] =
            majority(tree_first_sum, tree_first_carry, tree_carry[level][2*node+1]) << 1;
      end
    end
    charge = tree_sum[TREE_LEVELS][0] + tree_carry[TREE_LEVELS][0];
  end

  // PHASE
  logic apply_q;  // low in select cycles, high in apply cycles

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= !apply_q;
    end
  end

  // STAGE 1 TERMS
  // A return is compared with the epoch here, and stage 2 drops one whose carrier was cleared
  // by a select in between.
  logic [NUM_CARRIERS-1:0] term_kept_q;
  logic [NUM_CARRIERS-1:0] term_weighted_q;  // nonzero share, backlogged or not
  logic [NUM_CARRIERS-1:0] term_charge_q;
  logic [NUM_CARRIERS-1:0] term_refund_q;
  logic [NUM_CARRIERS-1:0] term_skip_q;
  logic [NUM_CARRIERS-1:0][7:0] term_gain_q;
  logic [CHARGE_W-1:0] term_cost_q;
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0][8:0] term_gain_diff_q;  // [c][k], c < k
  // The pair registers are kept for c below k, and (k, c) takes their negation. The gain
  // register holds the gain of c less the gain of k. The charge register holds the charge of k
  // less the charge of c, as the cost, as its complement (the negation less one) or as zero,
  // because only one carrier is charged in a cycle.
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0][CHARGE_W-1:0] term_charge_diff_q;
  logic [REFUND_W-1:0] term_refund_amount_q;
  logic [REFUND_W-1:0] term_skip_amount_q;
  logic [EPOCH_W-1:0] term_refund_epoch_q;  // checks only
  logic [EPOCH_W-1:0] term_skip_epoch_q;  // checks only
  logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_q;
  logic [NUM_CARRIERS-1:0] stale_q;  // cleared by the last select, in the apply cycle only
  logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch;  // counts the clears of each level

  // The epoch counts a clear from the edge of its select. Its register follows a cycle later,
  // which keeps the increment out of the select logic.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      epoch[c] = epoch_q[c] + EPOCH_W'(stale_q[c]);
    end
  end

  logic [NUM_CARRIERS-1:0] refund_hit;  // a refund that passes the epoch compare
  logic [NUM_CARRIERS-1:0] skip_hit;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      refund_hit[c] = refund_valid_i && (refund_idx_i == IDX_W'(c)) && (refund_epoch_i == epoch[c]);
      skip_hit[c] = skip_valid_i && (skip_idx_i == IDX_W'(c)) && (skip_epoch_i == epoch[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_kept_q          <= '0;
      term_weighted_q      <= '0;
      term_charge_q        <= '0;
      term_refund_q        <= '0;
      term_skip_q          <= '0;
      term_gain_q          <= '0;
      term_cost_q          <= '0;
      term_gain_diff_q     <= '0;
      term_charge_diff_q   <= '0;
      term_refund_amount_q <= '0;
      term_skip_amount_q   <= '0;
      term_refund_epoch_q  <= '0;
      term_skip_epoch_q    <= '0;
    end else begin
      term_kept_q          <= kept;
      term_cost_q          <= charge;
      term_refund_amount_q <= refund_i;
      term_skip_amount_q   <= skip_i;
      term_refund_epoch_q  <= refund_epoch_i;
      term_skip_epoch_q    <= skip_epoch_i;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        term_weighted_q[c] <= (share_i[c] != '0);
        term_charge_q[c]   <= charge_valid_i && (charge_idx_i == IDX_W'(c));
        for (int unsigned k = c + 1; k < NUM_CARRIERS; k++) begin
          term_gain_diff_q[c][k] <= gain_i ? (9'(share_i[c]) - 9'(share_i[k])) : '0;
          if (charge_valid_i && (charge_idx_i == IDX_W'(k))) begin
            term_charge_diff_q[c][k] <= charge;
          end else if (charge_valid_i && (charge_idx_i == IDX_W'(c))) begin
            term_charge_diff_q[c][k] <= ~charge;
          end else begin
            term_charge_diff_q[c][k] <= '0;
          end
        end
        term_refund_q[c] <= refund_hit[c];
        term_skip_q[c]   <= skip_hit[c];
        term_gain_q[c]   <= gain_i ? share_i[c] : '0;
      end
    end
  end

  // STAGE 2 STEPS AND PAIR DIFFERENCES
  // Every ordered pair gets its own difference, so the update needs no subtraction of a
  // searched floor. A return that passed the epoch compare in stage 1 is stale exactly when
  // its carrier was cleared since, so the registered clear stands in for a second compare.
  // Both input cycles of an apply predate the last select.
  logic  [NUM_CARRIERS-1:0] cleared_q;  // cleared by the last select
  step_t [NUM_CARRIERS-1:0] term_up;  // checks only
  step_t [NUM_CARRIERS-1:0] term_down;
  step_t [NUM_CARRIERS-1:0] term_net;  // gain less charge

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      term_up[c] = step_t'(term_gain_q[c]) +
                   ((term_refund_q[c] && !stale_q[c]) ? step_t'(term_refund_amount_q) : '0) +
                   ((term_skip_q[c] && !stale_q[c]) ? step_t'(term_skip_amount_q) : '0);
      term_down[c] = term_charge_q[c] ? step_t'(term_cost_q) : '0;
      term_net[c] = step_t'(term_gain_q[c]) - term_down[c];
    end
  end

  // Net of c less net of k, c < k, from the pair registers of stage 1
  diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] term_pair_net;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        term_pair_net[c][k] = '0;
        if (c < k) begin
          term_pair_net[c][k] = diff_t'($signed(term_gain_diff_q[c][k])) +
              {{(DIFF_W - CHARGE_W) {term_charge_q[c]}}, term_charge_diff_q[c][k]} +
              diff_t'(term_charge_q[c]);
        end
      end
    end
  end

  // The held terms load in every cycle, so in an apply cycle they are the terms of the select
  // cycle. Their gains and charges are summed and paired there already. The returns of both
  // folded cycles are summed per carrier as they arrive, because the drop applies to all of
  // them alike.
  diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] fold_net_diff_q;  // [c][k], c < k: c less k
  step_t [NUM_CARRIERS-1:0]                   fold_net_q;  // checks only
  step_t [NUM_CARRIERS-1:0]                   return_sum_q;  // this input cycle and the one before
  logic  [NUM_CARRIERS-1:0]                   fold_kept_q;
  logic  [NUM_CARRIERS-1:0]                   fold_weighted_q;
  logic  [NUM_CARRIERS-1:0]                   term_charge_steady_q;  // checks only, see the pick
  logic  [NUM_CARRIERS-1:0]                   fold_charge_q;  // checks only
  logic  [NUM_CARRIERS-1:0]                   fold_refund_q;  // checks only
  logic  [NUM_CARRIERS-1:0]                   fold_skip_q;  // checks only
  logic  [    REFUND_W-1:0]                   fold_refund_amount_q;  // checks only
  logic  [    REFUND_W-1:0]                   fold_skip_amount_q;  // checks only
  logic  [     EPOCH_W-1:0]                   fold_refund_epoch_q;  // checks only
  logic  [     EPOCH_W-1:0]                   fold_skip_epoch_q;  // checks only

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_net_diff_q      <= '0;
      fold_net_q           <= '0;
      return_sum_q         <= '0;
      fold_kept_q          <= '0;
      fold_weighted_q      <= '0;
      fold_charge_q        <= '0;
      fold_refund_q        <= '0;
      fold_skip_q          <= '0;
      fold_refund_amount_q <= '0;
      fold_skip_amount_q   <= '0;
      fold_refund_epoch_q  <= '0;
      fold_skip_epoch_q    <= '0;
    end else begin
      fold_net_q           <= term_net;
      fold_kept_q          <= term_kept_q;
      fold_weighted_q      <= term_weighted_q;
      fold_charge_q        <= term_charge_steady_q;
      fold_refund_q        <= term_refund_q;
      fold_skip_q          <= term_skip_q;
      fold_refund_amount_q <= term_refund_amount_q;
      fold_skip_amount_q   <= term_skip_amount_q;
      fold_refund_epoch_q  <= term_refund_epoch_q;
      fold_skip_epoch_q    <= term_skip_epoch_q;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        return_sum_q[c] <= (refund_hit[c] ? step_t'(refund_i) : '0) +
                           (skip_hit[c] ? step_t'(skip_i) : '0) +
                           (term_refund_q[c] ? step_t'(term_refund_amount_q) : '0) +
                           (term_skip_q[c] ? step_t'(term_skip_amount_q) : '0);
        for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
          fold_net_diff_q[c][k] <= term_pair_net[c][k];
        end
      end
    end
  end

  step_t [NUM_CARRIERS-1:0]                   return_kept;  // less the drop
  step_t [NUM_CARRIERS-1:0]                   step_q;  // checks only
  diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] step_diff_q;  // [c][k]: step of c less step of k
  logic  [NUM_CARRIERS-1:0]                   step_kept_q;  // kept in both input cycles
  logic  [NUM_CARRIERS-1:0]                   step_weighted_q;  // a share in both input cycles
  logic  [NUM_CARRIERS-1:0]                   step_charged_q;  // checks only

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      return_kept[c] = stale_q[c] ? '0 : return_sum_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q          <= '0;
      step_diff_q     <= '0;
      step_kept_q     <= '0;
      step_weighted_q <= '0;
      step_charged_q  <= '0;
    end else if (apply_q) begin
      step_kept_q     <= term_kept_q & fold_kept_q;
      step_weighted_q <= term_weighted_q & fold_weighted_q;
      step_charged_q  <= fold_charge_q | term_charge_steady_q;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        step_q[c] <= fold_net_q[c] + return_kept[c] + term_net[c];
        for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
          if (c < k) begin
            step_diff_q[c][k] <= fold_net_diff_q[c][k] + term_pair_net[c][k] +
                                 diff_t'(return_kept[c]) - diff_t'(return_kept[k]);
          end else if (c > k) begin
            step_diff_q[c][k] <= diff_t'(return_kept[c]) - diff_t'(return_kept[k]) -
                                 fold_net_diff_q[k][c] - term_pair_net[k][c];
          end
        end
      end
    end
  end

  // SELECT
  // A carrier whose backlog has ended is held while its sum is below the sum of every
  // continuing backlogged carrier, so it leaves only without debt. A continuing carrier lands
  // on its pair sum against the lowest continuing carrier, a leaver is cleared and a joiner
  // enters at zero. Ties for the lowest go to the lower index. The pair sum of (c, k) is the
  // negation of (k, c), so the signs alone order the carriers. A held carrier is below every
  // backlogged one, so the lowest is the lowest candidate for a hold when that one is held,
  // and the lowest backlogged carrier otherwise, and both are found in parallel.
  // Each pair sum is one add of two registers. The level differences are kept for c below k
  // only, and (k, c) subtracts the difference of (c, k).
  level_t      [NUM_CARRIERS-1:0]                   level_q;
  level_diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] level_diff_q;  // [c][k], c < k: c less k
  logic        [NUM_CARRIERS-1:0]                   kept_q;  // backlogged or held, with a level
  logic        [NUM_CARRIERS-1:0]                   backlogged;  // continuing and backlogged
  logic        [NUM_CARRIERS-1:0]                   hold_candidate;
  logic        [NUM_CARRIERS-1:0]                   held;
  logic        [NUM_CARRIERS-1:0]                   continuing;
  logic        [NUM_CARRIERS-1:0]                   clear;  // leaves the kept set in this cycle
  pair_t       [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_sum;
  logic        [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_over;  // pair sum above CAP
  logic        [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_below;  // [c][k]: sum of c below sum of k
  logic        [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_select;  // [c][k]: c lands on (c, k)
  logic        [NUM_CARRIERS-1:0]                   lowest_backlogged;
  logic        [NUM_CARRIERS-1:0]                   lowest_candidate;
  logic        [NUM_CARRIERS-1:0]                   lowest;
  logic        [NUM_CARRIERS-1:0]                   leaving;  // kept, and its backlog has ended
  logic        [NUM_CARRIERS-1:0]                   unheld;  // leaving with no hold possible

  always_comb begin
    backlogged     = kept_q & step_kept_q;
    hold_candidate = kept_q & ~step_kept_q & step_weighted_q;

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if (c < k) begin
          pair_sum[c][k] = pair_t'(level_diff_q[c][k]) + pair_t'(step_diff_q[c][k]);
        end else if (c > k) begin
          pair_sum[c][k] = pair_t'(step_diff_q[c][k]) - pair_t'(level_diff_q[k][c]);
        end else begin
          pair_sum[c][k] = '0;
        end
        pair_over[c][k]  = !pair_sum[c][k][PAIR_W-1] && (pair_sum[c][k][PAIR_W-2:LEVEL_W] != '0);
        pair_below[c][k] = pair_sum[c][k][PAIR_W-1];
      end
    end

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      held[c]              = hold_candidate[c] && (backlogged != '0);
      lowest_backlogged[c] = backlogged[c];
      lowest_candidate[c]  = hold_candidate[c];
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if (backlogged[k] && !pair_below[c][k]) begin
          held[c] = 1'b0;
        end
        if ((k < c) && backlogged[k] && !pair_below[c][k]) begin
          lowest_backlogged[c] = 1'b0;
        end
        if ((k > c) && backlogged[k] && pair_below[k][c]) begin
          lowest_backlogged[c] = 1'b0;
        end
        if ((k < c) && hold_candidate[k] && !pair_below[c][k]) begin
          lowest_candidate[c] = 1'b0;
        end
        if ((k > c) && hold_candidate[k] && pair_below[k][c]) begin
          lowest_candidate[c] = 1'b0;
        end
      end
    end

    // The clear is formed from the signs directly rather than from the hold, which keeps it two
    // gates shorter. a_clear_rule checks it against kept_q less continuing.
    continuing = backlogged | held;
    leaving    = kept_q & ~step_kept_q;
    unheld     = ~step_weighted_q | ((backlogged == '0) ? '1 : '0);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      clear[c] = !apply_q && leaving[c] && unheld[c];
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if (!apply_q && leaving[c] && backlogged[k] && !pair_below[c][k]) begin
          clear[c] = 1'b1;
        end
      end
    end
    lowest = ((lowest_candidate & held) != '0) ? lowest_candidate : lowest_backlogged;

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        pair_select[c][k] = continuing[c] && lowest[k] && (k != c);
      end
    end
  end

  // Only the low bits of a pair sum are kept, because a selected sum is never negative and one
  // above CAP is replaced.
  level_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_sum_q;
  logic   [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_over_q;
  logic   [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] pair_select_q;  // at most one per carrier
  logic   [NUM_CARRIERS-1:0]                   select_kept_q;  // kept set after the update

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_sum_q    <= '0;
      pair_over_q   <= '0;
      pair_select_q <= '0;
      select_kept_q <= '0;
      cleared_q     <= '0;
    end else if (!apply_q) begin
      pair_over_q   <= pair_over;
      pair_select_q <= pair_select;
      select_kept_q <= continuing | (step_kept_q & ~kept_q);
      cleared_q     <= clear;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
          pair_sum_q[c][k] <= pair_sum[c][k][LEVEL_W-1:0];
        end
      end
    end
  end

  assign epoch_o = epoch;

  // EPOCHS AND RETURN DROP
  // Each clear advances the epoch of its carrier, so the returns of the charges it forgave are
  // dropped. A copy of the clear that is set only in the apply cycle drops the returns of both
  // folded input cycles, which were compared with the epoch before the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
      epoch_q <= '0;
    end else begin
      stale_q <= clear;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (stale_q[c]) begin
          epoch_q[c] <= epoch_q[c] + EPOCH_W'(1);
        end
      end
    end
  end

  // APPLY
  // The differences are taken from the new levels, which covers a clear, a join and a hold
  // at CAP alike and leaves the differences plainly tied to the levels for the proofs. The kept
  // set loads with the levels, so a carrier outside it holds zero in every cycle.
  level_t      [NUM_CARRIERS-1:0]                   level_d;
  level_diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] level_diff_d;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      level_d[c] = '0;
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if (pair_select_q[c][k]) begin
          level_d[c] = level_d[c] | (pair_over_q[c][k] ? CAP : pair_sum_q[c][k]);
        end
      end
    end

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        level_diff_d[c][k] = '0;
        if (c < k) begin
          level_diff_d[c][k] = level_diff_t'(level_d[c]) - level_diff_t'(level_d[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q      <= '0;
      level_diff_q <= '0;
      kept_q       <= '0;
    end else if (apply_q) begin
      level_q      <= level_d;
      level_diff_q <= level_diff_d;
      kept_q       <= select_kept_q;
    end
  end

  // LARGEST LEVEL, TIES BY SHARE AND AGE
  // Carriers with a share come first, and share 0 only when no carrier with a share is backlogged.
  // Every pair is compared at once, and a carrier wins when it beats all other candidates.
  // Equal levels go to the smaller share and then to the carrier admitted least recently.
  // Gains lag the charges by the work in flight, so a larger share that lost such a tie would
  // pay a whole charge before its faster gains count, and would fall short of its window.
  logic [NUM_CARRIERS-1:0]                   weighted;  // kept and steady
  logic [NUM_CARRIERS-1:0]                   candidate;
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] older_q;  // [c][other]: c admitted before other
  logic [NUM_CARRIERS-1:0]                   winner;
  logic                                      best_valid;
  logic [       IDX_W-1:0]                   best_idx;

  // A carrier with a share is offered only when it was kept in each of the last six input
  // cycles, so that its join or leave is in the levels before its charge lands. While any
  // carrier with a share is kept, share 0 is not offered, even when none is steady yet.
  localparam int unsigned STEADY_CYCLES = 6;

  logic [NUM_CARRIERS-1:0][STEADY_CYCLES-2:0] kept_last_q;  // kept in the cycles before

  // A charge of a carrier that was kept in the five cycles before it was offered as steady,
  // because a kept carrier excludes share 0. The checks follow these charges to the update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_last_q          <= '0;
      term_charge_steady_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        kept_last_q[c] <= {kept_last_q[c][STEADY_CYCLES-3:0], kept[c]};
        term_charge_steady_q[c] <= charge_valid_i && (charge_idx_i == IDX_W'(c)) &&
                                   (kept_last_q[c] == '1);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      weighted[c] = kept[c] && (kept_last_q[c] == '1);
    end
    candidate = (kept != '0) ? weighted : backlog_i;

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      winner[c] = candidate[c];
      for (int unsigned other = 0; other < NUM_CARRIERS; other++) begin
        if ((other != c) && candidate[other] &&
            ((level_q[c] < level_q[other]) ||
             ((level_q[c] == level_q[other]) &&
              ((share_i[c] > share_i[other]) ||
               ((share_i[c] == share_i[other]) && older_q[other][c]))))) begin
          winner[c] = 1'b0;
        end
      end
    end

    best_valid = (winner != '0);
    best_idx   = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (winner[c]) begin
        best_idx = IDX_W'(c);
      end
    end
  end

  // A charge is in the levels four or five cycles after its input, depending on the phase, and
  // no pick is taken before that.
  logic [CHARGE_SETTLE-1:0] charge_last_q;
  logic                     pick_valid_q;
  logic [        IDX_W-1:0] pick_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_last_q <= '0;
      pick_valid_q  <= 1'b0;
      pick_idx_q    <= '0;
    end else begin
      charge_last_q <= {charge_last_q[CHARGE_SETTLE-2:0], charge_valid_i};
      pick_valid_q  <= best_valid && !charge_valid_i && (charge_last_q == '0);
      pick_idx_q    <= best_idx;
    end
  end

  // The admitted carrier becomes the most recent, and the lowest index is the oldest at reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        for (int unsigned other = 0; other < NUM_CARRIERS; other++) begin
          older_q[c][other] <= (c < other);
        end
      end
    end else if (charge_valid_i) begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (c != int'(charge_idx_i)) begin
          older_q[c][charge_idx_i] <= 1'b1;
          older_q[charge_idx_i][c] <= 1'b0;
        end
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_idx_o   = pick_idx_q;

  // CHECKS
  // exactly one of each pair is older, and the order has no cycle of three
  function automatic logic age_order_consistent(logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] older);
    for (int unsigned a = 0; a < NUM_CARRIERS; a++) begin
      if (older[a][a]) begin
        return 1'b0;
      end
      for (int unsigned b = 0; b < NUM_CARRIERS; b++) begin
        if ((a != b) && (older[a][b] == older[b][a])) begin
          return 1'b0;
        end
        for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
          if (older[a][b] && older[b][c] && older[c][a]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // stage 2 differences are the differences of the stage 2 steps
  function automatic logic steps_paired(step_t [NUM_CARRIERS-1:0] steps,
                                        diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] diffs);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if (diffs[c][k] != (diff_t'(steps[c]) - diff_t'(steps[k]))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // each registered level difference is the difference of the registered levels
  function automatic logic levels_paired(level_t [NUM_CARRIERS-1:0] levels,
                                         level_diff_t [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] diffs);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      for (int unsigned k = c + 1; k < NUM_CARRIERS; k++) begin
        if (diffs[c][k] != (level_diff_t'(levels[c]) - level_diff_t'(levels[k]))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // a return in stage 2 carries the epoch of its carrier before the clears it is tested against
  function automatic logic returns_epoched(
      logic [NUM_CARRIERS-1:0] refunds, logic [NUM_CARRIERS-1:0] skips,
      logic [EPOCH_W-1:0] refund_epoch, logic [EPOCH_W-1:0] skip_epoch,
      logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epochs, logic [NUM_CARRIERS-1:0] cleared);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (refunds[c] && ((refund_epoch + EPOCH_W'(cleared[c])) != epochs[c])) begin
        return 1'b0;
      end
      if (skips[c] && ((skip_epoch + EPOCH_W'(cleared[c])) != epochs[c])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // each kept carrier lands on at most one pair sum, against one lowest kept carrier
  function automatic logic selects_sound(logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] selects,
                                         logic [NUM_CARRIERS-1:0] kept_set);
    logic [NUM_CARRIERS-1:0] targets;
    targets = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if ((selects[c] & (selects[c] - 1'b1)) != '0) begin
        return 1'b0;
      end
      if (selects[c][c] || ((selects[c] != '0) && !kept_set[c])) begin
        return 1'b0;
      end
      targets = targets | selects[c];
    end
    if (((targets & (targets - 1'b1)) != '0) || ((targets & ~kept_set) != '0)) begin
      return 1'b0;
    end
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (targets[c] && (selects[c] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [NUM_CARRIERS-1:0] nonzero;
  logic [NUM_CARRIERS-1:0] not_above_best;
  logic [NUM_CARRIERS-1:0] share_fits;
  logic                    level_rest;  // carriers that are not kept hold zero
  logic                    level_floor;  // some kept carrier holds zero
  logic                    step_pairs;
  logic                    level_pairs;
  logic                    clears_epoched;
  logic                    select_single;
  logic                    drop_copied;  // stale_q matches the clear bits
  logic                    clear_rule;
  logic                    charge_not_joining;  // no steady charge lands on a joiner
  logic                    sums_tied;  // stage sums match the terms they hold

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      nonzero[c]        = (level_q[c] != '0);
      not_above_best[c] = !candidate[c] || (level_q[c] <= level_q[best_idx]);
      share_fits[c]     = ({1'b0, share_i[c]} <= 9'(SHARE_MAX));
    end
  end

  assign level_rest = ((~kept_q & nonzero) == '0);
  assign level_floor = (kept_q == '0) || ((kept_q & ~nonzero) != '0);
  assign step_pairs = steps_paired(step_q, step_diff_q);
  assign level_pairs = levels_paired(level_q, level_diff_q);
  assign clears_epoched = returns_epoched(
      term_refund_q, term_skip_q, term_refund_epoch_q, term_skip_epoch_q, epoch, stale_q
  ) && returns_epoched(
      fold_refund_q, fold_skip_q, fold_refund_epoch_q, fold_skip_epoch_q, epoch, cleared_q
  );
  assign select_single = selects_sound(pair_select_q, select_kept_q);
  assign charge_not_joining = apply_q || ((step_charged_q & step_kept_q & ~kept_q) == '0);
  assign drop_copied = (stale_q == (apply_q ? cleared_q : '0));
  assign clear_rule = (clear == (apply_q ? '0 : (kept_q & ~continuing)));

  always_comb begin
    sums_tied = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (return_sum_q[c] != ((term_refund_q[c] ? step_t'(term_refund_amount_q) : '0) +
                              (term_skip_q[c] ? step_t'(term_skip_amount_q) : '0) +
                              (fold_refund_q[c] ? step_t'(fold_refund_amount_q) : '0) +
                              (fold_skip_q[c] ? step_t'(fold_skip_amount_q) : '0))) begin
        sums_tied = 1'b0;
      end
      if (return_kept[c] != (term_up[c] - step_t'(term_gain_q[c]) + (stale_q[c] ? '0 :
          ((fold_refund_q[c] ? step_t'(fold_refund_amount_q) : '0) +
           (fold_skip_q[c] ? step_t'(fold_skip_amount_q) : '0))))) begin
        sums_tied = 1'b0;
      end
      for (int unsigned k = 0; k < NUM_CARRIERS; k++) begin
        if ((k > c) && (term_pair_net[c][k] != (diff_t'(term_net[c]) - diff_t'(term_net[k])))) begin
          sums_tied = 1'b0;
        end
        if ((k > c) && (fold_net_diff_q[c][k] != (diff_t'(fold_net_q[c]) - diff_t'(fold_net_q[k]))))
        begin
          sums_tied = 1'b0;
        end
      end
    end
  end

  `BZF_ASSERT_INIT(a_bound_fits, BOUND <= longint'(CAP))
  `BZF_ASSERT(a_level_rest, level_rest)
  `BZF_ASSERT(a_level_floor, level_floor)
  `BZF_ASSERT(a_step_pairs, step_pairs)
  `BZF_ASSERT(a_level_pairs, level_pairs)
  `BZF_ASSERT(a_clears_epoched, clears_epoched)
  `BZF_ASSERT(a_select_single, select_single)
  `BZF_ASSERT(a_drop_copied, drop_copied)
  `BZF_ASSERT(a_clear_rule, clear_rule)
  `BZF_ASSERT(a_charge_not_joining, charge_not_joining)
  `BZF_ASSERT(a_sums_tied, sums_tied)
  `BZF_ASSERT(a_phase_alternates, 1'b1 |=> (apply_q != $past(apply_q)))
  `BZF_ASSERT(a_share_fits, share_fits == '1)
  `BZF_ASSERT(a_pick_candidate, best_valid |-> candidate[best_idx])
  `BZF_ASSERT(a_pick_single, ((winner & (winner - 1'b1)) == '0))
  `BZF_ASSERT(a_pick_any, (candidate != '0) |-> best_valid)
  `BZF_ASSERT(a_pick_largest, best_valid |-> (not_above_best == '1))
  `BZF_ASSERT(a_share_first, (weighted != '0) |-> weighted[best_idx])
  `BZF_ASSERT(a_pick_kept_first, ((kept != '0) && best_valid) |-> weighted[best_idx])
  `BZF_ASSERT(a_age_order, age_order_consistent(older_q))
  `BZF_ASSERT(a_charge_backlogged, charge_valid_i |-> backlog_i[charge_idx_i])
  `BZF_ASSERT(a_charge_picked, charge_valid_i |-> (pick_valid_o && (charge_idx_i == pick_idx_o)))
  if (NUM_CARRIERS < (1 << IDX_W)) begin : g_index_range
    `BZF_ASSERT(a_refund_in_range, refund_valid_i |-> (int'(refund_idx_i) < NUM_CARRIERS))
    `BZF_ASSERT(a_skip_in_range, skip_valid_i |-> (int'(skip_idx_i) < NUM_CARRIERS))
  end
  `BZF_ASSERT_KNOWN(a_pick_known, {pick_valid_q, pick_idx_q})
  `BZF_ASSERT_KNOWN(a_input_known, {backlog_i, gain_i, charge_valid_i, refund_valid_i, skip_valid_i
                    })

`ifdef FORMAL
  // Single-expression forms for the prover, which does not take implications.
  f_level_rest :
  assert property (@(posedge clk_i) !rst_ni || level_rest);
  f_level_floor :
  assert property (@(posedge clk_i) !rst_ni || level_floor);
  f_step_pairs :
  assert property (@(posedge clk_i) !rst_ni || step_pairs);
  f_level_pairs :
  assert property (@(posedge clk_i) !rst_ni || level_pairs);
  f_clears_epoched :
  assert property (@(posedge clk_i) !rst_ni || clears_epoched);
  f_select_single :
  assert property (@(posedge clk_i) !rst_ni || select_single);
  f_drop_copied :
  assert property (@(posedge clk_i) !rst_ni || drop_copied);
  f_clear_rule :
  assert property (@(posedge clk_i) !rst_ni || clear_rule);
  f_charge_not_joining :
  assert property (@(posedge clk_i) !rst_ni || charge_not_joining);
  f_sums_tied :
  assert property (@(posedge clk_i) !rst_ni || sums_tied);
  f_phase_alternates :
  assert property (@(posedge clk_i) !rst_ni || !$past(rst_ni) || (apply_q != $past(apply_q)));
  f_pick_candidate :
  assert property (@(posedge clk_i) !rst_ni || !best_valid || candidate[best_idx]);
  f_pick_single :
  assert property (@(posedge clk_i) !rst_ni || ((winner & (winner - 1'b1)) == '0));
  f_pick_any :
  assert property (@(posedge clk_i) !rst_ni || (candidate == '0) || best_valid);
  f_pick_largest :
  assert property (@(posedge clk_i) !rst_ni || !best_valid || (not_above_best == '1));
  f_share_first :
  assert property (@(posedge clk_i) !rst_ni || (weighted == '0) || weighted[best_idx]);
  f_pick_kept_first :
  assert property (@(posedge clk_i) !rst_ni || (kept == '0) || !best_valid || weighted[best_idx]);
  f_charge_backlogged :
  assert property (@(posedge clk_i) !rst_ni || !charge_valid_i || backlog_i[charge_idx_i]);
  f_age_order :
  assert property (@(posedge clk_i) !rst_ni || age_order_consistent(older_q));
`endif

endmodule
