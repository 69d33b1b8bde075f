// Weighted deficit selection of the next carrier for one shared resource.
module bzf_sched_admit #(
  parameter int unsigned NUM_CARRIERS = 4,
  parameter int unsigned COST = 584,  // charge per unit of backlogged share
  parameter int unsigned IN_FLIGHT = 16,  // subbands that can hold charged work at once
  parameter int unsigned REFUND_W = 24,
  parameter int unsigned EPOCH_W = 4,
  localparam int unsigned IDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
  localparam int unsigned SHARE_SUM_MAX = NUM_CARRIERS * 255,
  localparam int unsigned SUM_W = $clog2(SHARE_SUM_MAX + 1),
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

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam deficit_t DEFICIT_MAX = deficit_t'((longint'(1) <<< (DEFICIT_W - 1)) - 1);
  localparam deficit_t DEFICIT_MIN = -DEFICIT_MAX;
  localparam deficit_t DEFICIT_BOUND = deficit_t'(BOUND);

  deficit_t [NUM_CARRIERS-1:0] deficit_q;
  logic     [       SUM_W-1:0] share_sum_q;
  deficit_t                    charge_q;
  logic                        pick_valid_q;
  logic     [       IDX_W-1:0] pick_idx_q;
  logic     [       IDX_W-1:0] rr_ptr_q;

  // BACKLOGGED SHARE SUM AND CHARGE
  logic     [       SUM_W-1:0] share_sum;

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
      charge_q    <= '0;
    end else begin
      share_sum_q <= share_sum;
      charge_q    <= deficit_t'(COST) * deficit_t'(share_sum);
    end
  end

  // DEFICIT COUNTERS
  function automatic deficit_t saturate(logic signed [DEFICIT_W:0] value);
    if (value > (DEFICIT_W + 1)'(DEFICIT_MAX)) begin
      return DEFICIT_MAX;
    end
    if (value < (DEFICIT_W + 1)'(DEFICIT_MIN)) begin
      return DEFICIT_MIN;
    end
    return deficit_t'(value);
  endfunction

  // A carrier that joins the backlog starts at the lowest deficit of those that stay in it.
  // Their deficits run below zero by the work charged ahead of its issue, so a joiner that
  // started at zero would take several subbands in a row.
  logic     [NUM_CARRIERS-1:0] backlog_q;
  deficit_t                    floor_deficit;
  logic                        floor_valid;

  always_comb begin
    floor_valid   = 1'b0;
    floor_deficit = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (backlog_q[c] && backlog_i[c] && (!floor_valid || (deficit_q[c] < floor_deficit))) begin
        floor_valid   = 1'b1;
        floor_deficit = deficit_q[c];
      end
    end
  end

  deficit_t [NUM_CARRIERS-1:0]              deficit_d;

  // A refund counts only if the carrier has stayed backlogged since its charge. A carrier
  // that left and joined again starts at the floor, so a refund of an older charge would
  // lift it above the others and let it win every pick.
  logic     [NUM_CARRIERS-1:0][EPOCH_W-1:0] epoch_q;
  logic     [NUM_CARRIERS-1:0]              refund_here;
  logic     [NUM_CARRIERS-1:0]              skip_here;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      refund_here[c] = refund_valid_i && (refund_idx_i == IDX_W'(c)) &&
                       (refund_epoch_i == epoch_q[c]);
      skip_here[c] = skip_valid_i && (skip_idx_i == IDX_W'(c)) && (skip_epoch_i == epoch_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (backlog_q[c] && !backlog_i[c]) begin
          epoch_q[c] <= epoch_q[c] + EPOCH_W'(1);
        end
      end
    end
  end

  assign epoch_o = epoch_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      logic signed [DEFICIT_W:0] next;
      next = (DEFICIT_W + 1)'(backlog_q[c] ? deficit_q[c] : floor_deficit);
      if (gain_i) begin
        next = next + (DEFICIT_W + 1)'({1'b0, share_i[c]});
      end
      if (charge_valid_i && (charge_idx_i == IDX_W'(c))) begin
        next = next - (DEFICIT_W + 1)'(charge_q);
      end
      if (refund_here[c]) begin
        next = next + (DEFICIT_W + 1)'({1'b0, refund_i});
      end
      if (skip_here[c]) begin
        next = next + (DEFICIT_W + 1)'({1'b0, skip_i});
      end
      deficit_d[c] = backlog_i[c] ? saturate(next) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      backlog_q <= '0;
    end else begin
      deficit_q <= deficit_d;
      backlog_q <= backlog_i;
    end
  end

  // LARGEST DEFICIT, TIES ROUND ROBIN
  // Carriers with a share come first, and share 0 only when no other carrier is backlogged.
  logic     [NUM_CARRIERS-1:0] weighted;
  logic     [NUM_CARRIERS-1:0] candidate;
  logic                        best_valid;
  logic     [       IDX_W-1:0] best_idx;
  deficit_t                    best_deficit;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      weighted[c] = backlog_i[c] && (share_i[c] != '0);
    end
    candidate    = (weighted != '0) ? weighted : backlog_i;

    best_valid   = 1'b0;
    best_idx     = '0;
    best_deficit = '0;
    for (int unsigned step = 0; step < NUM_CARRIERS; step++) begin
      automatic int unsigned idx = (int'(rr_ptr_q) + step) % NUM_CARRIERS;
      if (candidate[idx] && (!best_valid || (deficit_q[idx] > best_deficit))) begin
        best_valid   = 1'b1;
        best_idx     = IDX_W'(idx);
        best_deficit = deficit_q[idx];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
      rr_ptr_q     <= '0;
    end else begin
      pick_valid_q <= best_valid;
      pick_idx_q   <= best_idx;
      if (charge_valid_i) begin
        rr_ptr_q <= (charge_idx_i == IDX_W'(NUM_CARRIERS - 1)) ? '0 : charge_idx_i + IDX_W'(1);
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_idx_o   = pick_idx_q;
  assign share_sum_o  = share_sum_q;

  // CHECKS
  function automatic logic deficits_bounded(deficit_t [NUM_CARRIERS-1:0] deficits);
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if ((deficits[c] > DEFICIT_BOUND) || (deficits[c] < -DEFICIT_BOUND)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [NUM_CARRIERS-1:0] nonzero;
  logic [NUM_CARRIERS-1:0] not_above_best;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      nonzero[c]        = (deficit_q[c] != '0);
      not_above_best[c] = !candidate[c] || (deficit_q[c] <= best_deficit);
    end
  end

  `BZF_ASSERT_INIT(a_bound_fits, DEFICIT_BOUND < DEFICIT_MAX)
  `BZF_ASSERT(a_deficit_bounded, deficits_bounded(deficit_q))
  `BZF_ASSERT(a_idle_deficit_clear, (~$past(backlog_i) & nonzero) == '0)
  `BZF_ASSERT(a_pick_candidate, best_valid |-> candidate[best_idx])
  `BZF_ASSERT(a_pick_largest, best_valid |-> (not_above_best == '1))
  `BZF_ASSERT(a_share_first, (weighted != '0) |-> weighted[best_idx])
  `BZF_ASSERT(a_charge_backlogged, charge_valid_i |-> backlog_i[charge_idx_i])
  `BZF_ASSERT_KNOWN(a_pick_known, {pick_valid_q, pick_idx_q})

`ifdef FORMAL
  // Single-expression forms for the prover, which does not take implications.
  f_deficit_bounded :
  assert property (@(posedge clk_i) !rst_ni || deficits_bounded(deficit_q));
  f_pick_candidate :
  assert property (@(posedge clk_i) !rst_ni || !best_valid || candidate[best_idx]);
  f_pick_largest :
  assert property (@(posedge clk_i) !rst_ni || !best_valid || (not_above_best == '1));
  f_share_first :
  assert property (@(posedge clk_i) !rst_ni || (weighted == '0) || weighted[best_idx]);
  f_charge_backlogged :
  assert property (@(posedge clk_i) !rst_ni || !charge_valid_i || backlog_i[charge_idx_i]);
  f_idle_deficit_clear :
  assert property (@(posedge clk_i) !rst_ni || ((~backlog_q & nonzero) == '0));
`endif

endmodule
