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
  parameter int unsigned WINDOW = 32,  // admissions per service window
  localparam int unsigned COST = G_STEPS + 3 * S_STEPS + P_STEPS,
  localparam int unsigned IDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1,
  localparam int unsigned SUM_W = $clog2(NUM_CARRIERS * 255 + 1),
  localparam int unsigned SHARE_SUM_MAX = NUM_CARRIERS * SHARE_MAX,
  localparam int unsigned REFUND_W = $clog2(COST * SHARE_SUM_MAX + 1),
  localparam int unsigned ENTRY_W = (IN_FLIGHT > 1) ? $clog2(IN_FLIGHT) : 1,
  localparam int unsigned OWED_W = $clog2(COST + 1),
  localparam int unsigned GRAM_W = $clog2(G_STEPS + 1),
  localparam longint unsigned BOUND = longint'(NUM_CARRIERS) * (longint'(IN_FLIGHT) + 2) *
                                      longint'(COST) * longint'(SHARE_SUM_MAX)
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
    .refund_valid_i(refund_valid_i),
    .refund_idx_i  (refund_idx),
    .refund_i      (refund_amount),
    .refund_epoch_i(refund_epoch),
    .skip_valid_i  (skip_valid_i),
    .skip_idx_i    (skip_idx),
    .skip_i        (skip_amount),
    .skip_epoch_i  (skip_epoch),
    .pick_valid_o  (pick_valid),
    .pick_idx_o    (pick_idx),
    .share_sum_o   (share_sum),
    .epoch_o       (epoch)
  );

`ifdef FORMAL
  bzf_fv_reset u_fv_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
  );
`endif

  // ADMITTED SUBBANDS
  // One entry per context that holds charged work, with the issue cycles that it still owes.
  // Cycles leave an entry by issue (gain), by the path decision (refund) or as a pass that is
  // known never to issue (skip), and the entry is freed when it owes nothing. The Gram pass
  // issues first, so the first gains of an entry are its Gram cycles.
  logic [IN_FLIGHT-1:0]              entry_valid_q;
  logic [IN_FLIGHT-1:0]              entry_decided_q;
  logic [IN_FLIGHT-1:0][  IDX_W-1:0] entry_car_q;
  logic [IN_FLIGHT-1:0][  SUM_W-1:0] entry_sum_q;
  logic [IN_FLIGHT-1:0][ OWED_W-1:0] entry_owed_q;
  logic [IN_FLIGHT-1:0][ GRAM_W-1:0] entry_gram_q;  // Gram cycles still to issue
  logic [IN_FLIGHT-1:0][EPOCH_W-1:0] entry_epoch_q;  // deficit epoch at the charge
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
  assign skip_idx      = entry_car_q[skip_entry_i];
  assign skip_epoch    = entry_epoch_q[skip_entry_i];
  assign skip_amount   = REFUND_W'(skip_cycles_i) * REFUND_W'(entry_sum_q[skip_entry_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_decided_q <= '0;
      entry_car_q     <= '0;
      entry_sum_q     <= '0;
      entry_owed_q    <= '0;
      entry_gram_q    <= '0;
      entry_epoch_q   <= '0;
      entry_window_q  <= '0;
      charge_prev_q   <= 1'b0;
      newest_q        <= '0;
    end else begin
      charge_prev_q <= charge_valid_i;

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
        entry_valid_q[drop_entry_i] <= 1'b0;
      end

      if (charge_valid_i) begin
        entry_valid_q[free_entry]   <= 1'b1;
        entry_decided_q[free_entry] <= 1'b0;
        entry_car_q[free_entry]     <= pick_idx;
        entry_sum_q[free_entry]     <= share_sum;
        entry_owed_q[free_entry]    <= OWED_W'(COST);
        entry_gram_q[free_entry]    <= GRAM_W'(G_STEPS);
        entry_epoch_q[free_entry]   <= epoch[pick_idx];
        entry_window_q[free_entry]  <= window_take;
        newest_q                    <= free_entry;
      end
    end
  end

  // ENVIRONMENT
  logic [NUM_CARRIERS-1:0][7:0] share_prev_q;
  logic [NUM_CARRIERS-1:0]      backlog_prev_q;
  logic                         gram_done;
  logic [NUM_CARRIERS-1:0]      clearing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_prev_q   <= '0;
      backlog_prev_q <= '0;
    end else begin
      share_prev_q   <= share_i;
      backlog_prev_q <= backlog_i;
    end
  end

  always_comb begin
    gram_done = 1'b1;
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (entry_valid_q[e] && (ENTRY_W'(e) != newest_q) && (entry_gram_q[e] != '0)) begin
        gram_done = 1'b0;
      end
    end
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      clearing[c] = backlog_prev_q[c] && (!backlog_i[c] || (share_i != share_prev_q));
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
  logic rule_epoch;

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

    // the path decision comes once per subband, after its Gram pass
    rule_refund = !refund_valid_i ||
                  ((int'(refund_entry_i) < IN_FLIGHT) && entry_valid_q[refund_entry_i] &&
                   !entry_decided_q[refund_entry_i] && (refund_steps_i != '0) &&
                   (entry_gram_q[refund_entry_i] == '0) &&
                   (entry_owed_q[refund_entry_i] >= refund_cycles) &&
                   !(gain_i && (gain_entry_i == refund_entry_i)));

    // A pass that is known never to issue can be returned at any time after the charge, also
    // while the Gram pass of its subband still runs (an abort), but never a Gram cycle.
    rule_skip = !skip_valid_i ||
                ((int'(skip_entry_i) < IN_FLIGHT) && entry_valid_q[skip_entry_i] &&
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
                 !(skip_valid_i && (skip_entry_i == drop_entry_i)));

    // A carrier's epoch does not come round to the epoch of a charge that can still be
    // returned, which takes 2^EPOCH_W clears while that subband is in flight.
    rule_epoch = 1'b1;
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (entry_valid_q[e] && (entry_owed_q[e] != '0) && clearing[entry_car_q[e]] &&
          ((epoch[entry_car_q[e]] + EPOCH_W'(1)) == entry_epoch_q[e])) begin
        rule_epoch = 1'b0;
      end
    end
  end

  logic rules_kept;

  assign rules_kept = rule_share && rule_charge && rule_gain && rule_refund && rule_skip &&
                      rule_drop && rule_epoch;

  // shares may take any value in the first cycle after reset
  logic shares_seen_q;
  logic shares_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shares_seen_q <= 1'b0;
    end else begin
      shares_seen_q <= 1'b1;
    end
  end

  assign shares_held = !shares_seen_q || (share_i == share_prev_q);

  // WAIT FOR SERVICE
  // A carrier that stays backlogged with a nonzero share s counts the admissions of the
  // others since its own last admission. Each of them lowers the admitted carrier's deficit
  // against the waiting one by at least 2 x G_STEPS x s once its Gram pass has issued, so
  // with deficits within the bound B each other carrier is admitted at most
  // 2B / (2 x G_STEPS x s) + IN_FLIGHT + 2 times.
  localparam int unsigned WAIT_W = $clog2(NUM_CARRIERS * (BOUND + longint'(IN_FLIGHT) + 2) + 1);

  logic [NUM_CARRIERS-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_CARRIERS-1:0]             wait_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        if (!backlog_i[c] || (share_i[c] == '0) || !shares_held ||
            (charge_valid_i && (pick_idx == IDX_W'(c)))) begin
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
          (BOUND + (longint'(IN_FLIGHT) + 2) * longint'(G_STEPS) * share);
      wait_ok[c] = (share == 0) || ((longint'(wait_q[c]) * longint'(G_STEPS) * share) <= limit);
    end
  end

  // SERVICE WINDOW
  // One window of WINDOW admissions opens at an admission chosen by window_start_i while the
  // backlogged set and shares hold still. Returns count against the admission they belong
  // to, so the check waits until every subband of the window owes nothing.
  localparam int unsigned NET_W = $clog2(
      (WINDOW + IN_FLIGHT) * COST * SHARE_SUM_MAX + 1
  ) + 2 * $clog2(
      SHARE_SUM_MAX + 1
  ) + 3;

  typedef logic signed [NET_W-1:0] net_t;

  logic                          window_open_q;
  logic                          window_done_q;
  logic                          window_checked_q;
  logic [$clog2(WINDOW + 1)-1:0] window_count_q;
  logic [      NUM_CARRIERS-1:0] window_set_q;
  net_t [      NUM_CARRIERS-1:0] window_net_q;
  logic                          window_held;
  logic                          window_settled;
  logic                          window_fair;
  logic                          window_checked;
  net_t                          backlog_share;
  net_t                          window_share;
  net_t                          window_total;
  net_t [      NUM_CARRIERS-1:0] window_charge;
  net_t [      NUM_CARRIERS-1:0] window_return;

  always_comb begin
    backlog_share = '0;
    window_share  = '0;
    window_total  = '0;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (backlog_i[c]) begin
        backlog_share = backlog_share + net_t'(share_i[c]);
      end
      if (window_set_q[c]) begin
        window_share = window_share + net_t'(share_i[c]);
      end
      window_total = window_total + window_net_q[c];
    end

    window_held = (backlog_i == backlog_prev_q) && shares_held;
    window_take = charge_valid_i && window_held &&
                  (window_open_q || (!window_done_q && window_start_i));
    window_settled = 1'b1;
    for (int unsigned e = 0; e < IN_FLIGHT; e++) begin
      if (entry_valid_q[e] && entry_window_q[e] && (entry_owed_q[e] != '0)) begin
        window_settled = 1'b0;
      end
    end

    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      window_charge[c] = (window_take && (pick_idx == IDX_W'(c))) ?
                         net_t'(COST) * backlog_share : '0;
      window_return[c] = ((refund_valid_i && entry_window_q[refund_entry_i] &&
                           (refund_idx == IDX_W'(c))) ? net_t'(refund_amount) : '0) +
                         ((skip_valid_i && entry_window_q[skip_entry_i] &&
                           (skip_idx == IDX_W'(c))) ? net_t'(skip_amount) : '0);
    end

    window_fair = 1'b1;
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      if (window_set_q[c] && (share_i[c] != '0) &&
          ((window_share * window_net_q[c] + net_t'(COST) * window_share * window_share) <
           (net_t'(share_i[c]) * window_total))) begin
        window_fair = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q    <= 1'b0;
      window_done_q    <= 1'b0;
      window_checked_q <= 1'b0;
      window_count_q   <= '0;
      window_set_q     <= '0;
      window_net_q     <= '0;
    end else begin
      // a change of the backlogged set before the last admission ends the window unchecked
      if (window_open_q && !window_held) begin
        window_open_q <= 1'b0;
        window_done_q <= 1'b1;
        window_set_q  <= '0;
      end else if (window_take) begin
        window_open_q  <= (window_count_q != ($bits(window_count_q))'(WINDOW - 1));
        window_done_q  <= (window_count_q == ($bits(window_count_q))'(WINDOW - 1));
        window_count_q <= window_count_q + 1'b1;
        window_set_q   <= backlog_i;
      end

      // a charge and a return of one carrier can meet in a cycle
      for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
        window_net_q[c] <= window_net_q[c] + window_charge[c] - window_return[c];
      end

      if (window_checked) begin
        window_checked_q <= 1'b1;
      end
    end
  end

  assign window_checked = window_done_q && !window_open_q && (window_set_q != '0) &&
                          window_settled && !window_checked_q;

  // LARGEST DEFICIT STEP
  // A step within a quarter of the deficit register cannot carry a deficit that lies inside the
  // quarter past its sign, so the set-back of the unit sees every overflow.
  localparam int unsigned DEFICIT_W = $clog2(BOUND + 1) + 2;
  localparam longint STEP_LIMIT = longint'(1) <<< (DEFICIT_W - 2);

  logic [NUM_CARRIERS-1:0] step_fits;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CARRIERS; c++) begin
      step_fits[c] = ($signed(u_admit.delta_q[c]) <= STEP_LIMIT) &&
          ($signed(u_admit.delta_q[c]) >= -STEP_LIMIT);
    end
  end

  // CHECKS
`ifdef FORMAL
  r_rules_kept :
  assume property (@(posedge clk_i) !rst_ni || rules_kept);
  if (STABLE_SHARES) begin : g_stable_shares
    r_shares_held :
    assume property (@(posedge clk_i) !rst_ni || shares_held);
  end
  f_step_fits :
  assert property (@(posedge clk_i) !rst_ni || (step_fits == '1));
  f_service_wait :
  assert property (@(posedge clk_i) !rst_ni || (wait_ok == '1));
  f_service_window :
  assert property (@(posedge clk_i) !rst_ni || !window_checked || window_fair);
  f_window_reached :
  cover property (@(posedge clk_i) rst_ni && window_checked);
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
  a_rule_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rule_epoch)
  else $error("stimulus breaks the epoch rule of the admission model");
  a_step_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step_fits == '1))
  else $error("a deficit step is larger than a quarter of the deficit register");
  a_service_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wait_ok == '1))
  else $error("a backlogged carrier waited past its admission limit");
  a_service_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_checked |-> window_fair)
  else $error("a carrier got less than its share of a service window");
`endif

endmodule
