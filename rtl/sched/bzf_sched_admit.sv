// Weighted deficit selection of the next carrier for one shared resource.
module bzf_sched_admit #(
  parameter int unsigned NUM_CARRIERS = 4,
  parameter int unsigned COST = 584,  // charge per unit of backlogged share
  parameter int unsigned IN_FLIGHT = 16,  // subbands that can hold charged work at once
  parameter int unsigned REFUND_W = 24,
  parameter int unsigned EPOCH_W = 4,
  parameter int unsigned SHARE_MAX = 255,  // largest share that is ever written
  localparam int unsigned IDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
  localparam int unsigned SUM_W = $clog2(NUM_CARRIERS * 255 + 1),
  localparam int unsigned SHARE_SUM_MAX = NUM_CARRIERS * SHARE_MAX,
  localparam longint unsigned BOUND = longint'(NUM_CARRIERS) * (longint'(IN_FLIGHT) + 2) *
                                      longint'(COST) * longint'(SHARE_SUM_MAX),
  localparam int unsigned DEFICIT_W = $clog2(BOUND + 1) + 2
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
  output logic [SUM_W-1:0] share_sum_o,  // backlogged shares behind a charge
  output logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_o  // counts the clears of each deficit
);

  `include "bzf_assert.svh"

  localparam int unsigned DELTA_W = ((DEFICIT_W > REFUND_W) ? DEFICIT_W : REFUND_W + 1) + 2;
  localparam int unsigned STEP_LATENCY = 4;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  localparam deficit_t DEFICIT_BOUND = deficit_t'(BOUND);

  // BACKLOGGED SHARE SUM AND COST OF AN ADMISSION
  logic   [SUM_W-1:0] share_sum;
  logic   [SUM_W-1:0] share_sum_q;
  delta_t             cost_q;

  always_comb begin
    share_sum = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (backlog_i[c]) begin
        share_sum = share_sum + SUM_W'(share_i[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_sum_q <= '0;
      cost_q      <= '0;
    end else begin
      share_sum_q <= share_sum;
      cost_q      <= delta_t'(COST) * delta_t'(share_sum);
    end
  end

  assign share_sum_o = share_sum_q;

  // RESTART AND EPOCHS
  // A share write restarts every deficit at zero, because the charges in flight were made at
  // the old weights and their issue cycles will gain at the new ones. Each clear of a deficit
  // advances its epoch, so the refunds and skips of a cleared charge are dropped.
  logic [NUM_CARRIERS-1:0][        7:0] share_q;
  logic [NUM_CARRIERS-1:0]              backlog_q;
  logic [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_q;
  logic                                 restart;
  logic [NUM_CARRIERS-1:0]              keep;  // deficit survives this cycle's step

  assign restart = (share_i != share_q);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      keep[c] = backlog_i[c] && (share_i[c] != '0) && !restart;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q   <= '0;
      backlog_q <= '0;
      epoch_q   <= '0;
    end else begin
      share_q   <= share_i;
      backlog_q <= backlog_i;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (backlog_q[c] && (!backlog_i[c] || restart)) begin
          epoch_q[c] <= epoch_q[c] + EPOCH_W'(1);
        end
      end
    end
  end

  assign epoch_o = epoch_q;

  // STEP OF EACH DEFICIT
  // The charge, the gain, the refund and the skip of a cycle are registered, summed into one
  // delta per carrier over the next two cycles and added in the cycle after, so a step reaches
  // deficit_q STEP_LATENCY cycles after its inputs. A carrier with share 0 keeps a deficit of
  // zero.
  logic [NUM_CARRIERS-1:0] refund_here;
  logic [NUM_CARRIERS-1:0] skip_here;
  logic [NUM_CARRIERS-1:0] charge_here;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      charge_here[c] = charge_valid_i && (charge_idx_i == IDX_W'(c));
      refund_here[c] = refund_valid_i && (refund_idx_i == IDX_W'(c)) &&
                       (refund_epoch_i == epoch_q[c]);
      skip_here[c] = skip_valid_i && (skip_idx_i == IDX_W'(c)) && (skip_epoch_i == epoch_q[c]);
    end
  end

  // FLOOR SUBTRACTION
  // Only differences between deficits matter, so the lowest kept deficit is subtracted from
  // every carrier that keeps its own, never in a cycle with a charge. This holds the levels
  // within the bound when the backlogged set changes between an admission and its issue
  // cycles. A subtraction reaches deficit_q after the step latency, so a floor is taken only
  // when no shift or restart is still on its way.
  deficit_t [NUM_CARRIERS-1:0] deficit_q;
  logic     [NUM_CARRIERS-1:0] held_q;  // deficit_q is a kept deficit
  logic     [NUM_CARRIERS-1:0] lowest;
  deficit_t                    lowest_deficit;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      lowest[c] = held_q[c];
      for (int unsigned other = 0; other < NUM_CARRIERS; other++) begin
        if ((other != c) && held_q[other] &&
            ((deficit_q[c] > deficit_q[other]) ||
             ((deficit_q[c] == deficit_q[other]) && (other < c)))) begin
          lowest[c] = 1'b0;
        end
      end
    end
    lowest_deficit = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (lowest[c]) begin
        lowest_deficit = deficit_q[c];
      end
    end
  end

  // REGISTERED STEP TERMS
  logic                      shift;
  logic   [STEP_LATENCY-2:0] shift_history_q;  // shifts and restarts on their way
  logic                      gain_q;
  logic   [NUM_CARRIERS-1:0] keep_q;
  logic   [NUM_CARRIERS-1:0] refund_hit_q;
  logic   [NUM_CARRIERS-1:0] skip_hit_q;
  logic   [    REFUND_W-1:0] refund_amount_q;
  logic   [    REFUND_W-1:0] skip_amount_q;
  delta_t [NUM_CARRIERS-1:0] subtract_q;  // charge or floor

  assign shift = (shift_history_q == '0) && !restart && !charge_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_history_q <= '0;
      gain_q          <= 1'b0;
      keep_q          <= '0;
      refund_hit_q    <= '0;
      skip_hit_q      <= '0;
      refund_amount_q <= '0;
      skip_amount_q   <= '0;
      subtract_q      <= '0;
    end else begin
      shift_history_q <= {shift_history_q[STEP_LATENCY-3:0], shift || restart};
      gain_q          <= gain_i;
      keep_q          <= keep;
      refund_hit_q    <= refund_here;
      skip_hit_q      <= skip_here;
      refund_amount_q <= refund_i;
      skip_amount_q   <= skip_i;
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (charge_here[c]) begin
          subtract_q[c] <= cost_q;
        end else if (shift && keep_q[c] && keep[c]) begin
          subtract_q[c] <= delta_t'(lowest_deficit);
        end else begin
          subtract_q[c] <= '0;
        end
      end
    end
  end

  // The four terms are added in pairs and the pair sums a cycle later, so that no stage holds
  // more than one carry chain.
  delta_t [NUM_CARRIERS-1:0] gain_refund_q;
  delta_t [NUM_CARRIERS-1:0] skip_subtract_q;
  logic   [NUM_CARRIERS-1:0] pair_keep_q;
  logic   [NUM_CARRIERS-1:0] live_q;  // delta_q belongs to a deficit that is kept
  delta_t [NUM_CARRIERS-1:0] delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_refund_q   <= '0;
      skip_subtract_q <= '0;
      pair_keep_q     <= '0;
      delta_q         <= '0;
      live_q          <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        gain_refund_q[c] <= (gain_q ? delta_t'({1'b0, share_q[c]}) : '0) +
                            (refund_hit_q[c] ? delta_t'({1'b0, refund_amount_q}) : '0);
        skip_subtract_q[c] <= (skip_hit_q[c] ? delta_t'({1'b0, skip_amount_q}) : '0) -
                              subtract_q[c];
        delta_q[c] <= pair_keep_q[c] ? gain_refund_q[c] + skip_subtract_q[c] : '0;
      end
      pair_keep_q <= keep_q;
      live_q      <= pair_keep_q;
    end
  end

  // DEFICIT COUNTERS
  // A deficit that leaves a quarter of its register is set back to the quarter's edge in the
  // next cycle, which keeps a fault from wrapping it. The test is registered, so the add is
  // the only logic in front of the deficit register. The bound is under a quarter of the
  // range, so a deficit within it is never set back.
  localparam deficit_t QUARTER_HIGH = deficit_t'((longint'(1) <<< (DEFICIT_W - 2)) - 1);
  localparam deficit_t QUARTER_LOW = -deficit_t'(longint'(1) <<< (DEFICIT_W - 2));

  logic     [NUM_CARRIERS-1:0] high_q;  // deficit_q is above the quarter
  logic     [NUM_CARRIERS-1:0] low_q;
  deficit_t [NUM_CARRIERS-1:0] deficit_d;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (!live_q[c]) begin
        deficit_d[c] = '0;
      end else if (high_q[c]) begin
        deficit_d[c] = QUARTER_HIGH;
      end else if (low_q[c]) begin
        deficit_d[c] = QUARTER_LOW;
      end else begin
        deficit_d[c] = deficit_q[c] + deficit_t'(delta_q[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
      low_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        high_q[c] <= (deficit_d[c][DEFICIT_W-1-:2] == 2'b01);
        low_q[c]  <= (deficit_d[c][DEFICIT_W-1-:2] == 2'b10);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      held_q    <= '0;
    end else begin
      deficit_q <= deficit_d;
      held_q    <= live_q;
    end
  end

  // LARGEST DEFICIT, TIES BY SHARE AND AGE
  // Carriers with a share come first, and share 0 only when no other carrier is backlogged.
  // Every pair is compared at once, and a carrier wins when it beats all other candidates.
  // Equal deficits go to the smaller share and then to the carrier admitted least recently.
  // Gains lag the charges by the work in flight, so a larger share that lost such a tie would
  // pay a whole charge before its faster gains count, and would fall short of its window.
  logic [NUM_CARRIERS-1:0]                   weighted;
  logic [NUM_CARRIERS-1:0]                   candidate;
  logic [NUM_CARRIERS-1:0][NUM_CARRIERS-1:0] older_q;  // [c][other]: c admitted before other
  logic [NUM_CARRIERS-1:0]                   winner;
  logic                                      best_valid;
  logic [       IDX_W-1:0]                   best_idx;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      weighted[c] = backlog_i[c] && (share_i[c] != '0);
    end
    candidate = (weighted != '0) ? weighted : backlog_i;

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      winner[c] = candidate[c];
      for (int unsigned other = 0; other < NUM_CARRIERS; other++) begin
        if ((other != c) && candidate[other] &&
            ((deficit_q[c] < deficit_q[other]) ||
             ((deficit_q[c] == deficit_q[other]) &&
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

  // A charge reaches deficit_q after the step latency, and no pick is offered before that.
  logic [STEP_LATENCY-2:0] charge_last_q;
  logic pick_valid_q;
  logic [IDX_W-1:0] pick_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_last_q <= '0;
      pick_valid_q  <= 1'b0;
      pick_idx_q    <= '0;
    end else begin
      charge_last_q <= {charge_last_q[STEP_LATENCY-3:0], charge_valid_i};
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
  function automatic logic deficits_bounded(deficit_t [NUM_CARRIERS-1:0] deficits);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if ((deficits[c] > DEFICIT_BOUND) || (deficits[c] < -DEFICIT_BOUND)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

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

  logic [STEP_LATENCY-2:0][NUM_CARRIERS-1:0] backlog_history_q;  // checks only
  logic [NUM_CARRIERS-1:0] backlog_oldest;
  logic [NUM_CARRIERS-1:0] nonzero;
  logic [NUM_CARRIERS-1:0] not_above_best;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_history_q <= '0;
    end else begin
      backlog_history_q <= {backlog_history_q[STEP_LATENCY-3:0], backlog_q};
    end
  end

  assign backlog_oldest = backlog_history_q[STEP_LATENCY-2];  // backlog of deficit_q's step

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      nonzero[c]        = (deficit_q[c] != '0);
      not_above_best[c] = !candidate[c] || (deficit_q[c] <= deficit_q[best_idx]);
    end
  end

  `BZF_ASSERT_INIT(a_bound_fits, DEFICIT_BOUND <= QUARTER_HIGH)
  `BZF_ASSERT(a_deficit_bounded, deficits_bounded(deficit_q))
  `BZF_ASSERT(a_idle_deficit_clear, (~backlog_oldest & nonzero) == '0)
  `BZF_ASSERT(a_pick_candidate, best_valid |-> candidate[best_idx])
  `BZF_ASSERT(a_pick_single, ((winner & (winner - 1'b1)) == '0))
  `BZF_ASSERT(a_pick_any, (candidate != '0) |-> best_valid)
  `BZF_ASSERT(a_pick_largest, best_valid |-> (not_above_best == '1))
  `BZF_ASSERT(a_share_first, (weighted != '0) |-> weighted[best_idx])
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
  f_deficit_bounded :
  assert property (@(posedge clk_i) !rst_ni || deficits_bounded(deficit_q));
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
  f_charge_backlogged :
  assert property (@(posedge clk_i) !rst_ni || !charge_valid_i || backlog_i[charge_idx_i]);
  f_idle_deficit_clear :
  assert property (@(posedge clk_i) !rst_ni || ((~backlog_oldest & nonzero) == '0));
`endif

endmodule
