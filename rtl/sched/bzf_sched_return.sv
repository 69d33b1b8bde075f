// Return of array work that was charged at admission and will never issue.
module bzf_sched_return
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned SUM_W    = 10,
  parameter int unsigned REFUND_W = 18,
  parameter int unsigned EPOCH_W  = 4
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic [NUM_CTX-1:0][  SUM_W-1:0] share_sum_i,  // share sum of the charge
  input logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_i,      // deficit epoch of the charge
  input logic [NUM_CTX-1:0]              gram_i,       // context is in gram or dom
  input logic [NUM_CTX-1:0]              aborted_i,    // job of the context is aborted
  input logic [NUM_CTX-1:0]              singular_i,   // chol found the subband singular
  input logic [NUM_CAR-1:0][EPOCH_W-1:0] epoch_now_i,  // current deficit epochs

  // charge and issue of the product pass
  input logic charge_valid_i,
  input ctx_t charge_ctx_i,
  input logic issue_valid_i,
  input ctx_t issue_ctx_i,
  input logic unissue_valid_i,  // issued pass withdrawn from the prod wait unread
  input ctx_t unissue_ctx_i,

  // subband withdrawn from the gram wait, never in the port's cycle of a decision
  input logic drop_valid_i,
  input logic drop_pass_i,   // its Gram pass, else its series steps
  input ctx_t drop_ctx_i,

  // path decision
  input logic        dec_valid_i,
  input ctx_t        dec_ctx_i,
  input path_e       dec_path_i,
  input logic  [2:0] dec_terms_i,

  // array admission
  output logic refund_valid_o,
  output car_t refund_car_o,
  output logic [REFUND_W-1:0] refund_amount_o,
  output logic [EPOCH_W-1:0] refund_epoch_o,
  output logic refund_current_o,  // no clear of the carrier since the charge
  output logic skip_valid_o,
  output car_t skip_car_o,
  output logic [REFUND_W-1:0] skip_amount_o,
  output logic [EPOCH_W-1:0] skip_epoch_o,
  output logic skip_current_o,
  output logic [NUM_CTX-1:0] owed_o  // product pass charged, neither issued nor returned
);

  `include "bzf_assert.svh"

  // CHARGES NOT YET CLEARED
  // A clear of the deficit forgives every charge of its carrier, so a context drops its current
  // bit at the first clear after its charge. The epoch alone cannot tell, because it comes
  // round after 2^EPOCH_W clears. A clear is seen here a cycle late, as a change of the epoch,
  // and a return reaches the deficit one or two cycles after it reads this bit, so the few
  // clears in between are caught by the epoch compare of the admission.
  logic [NUM_CAR-1:0][EPOCH_W-1:0] epoch_last_q;
  logic [NUM_CAR-1:0]              cleared;
  logic [NUM_CTX-1:0]              current_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      cleared[c] = (epoch_now_i[c] != epoch_last_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_last_q <= '0;
      current_q    <= '0;
    end else begin
      epoch_last_q <= epoch_now_i;
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if (charge_valid_i && (charge_ctx_i == ctx_t'(x))) begin
          current_q[x] <= 1'b1;
        end else if (cleared[ctx_car(ctx_t'(x))]) begin
          current_q[x] <= 1'b0;
        end
      end
    end
  end

  // REFUND AT THE PATH DECISION OR THE GRAM WAIT
  // Series steps that the decision leaves out are returned, three for the exact path. A
  // subband withdrawn from the gram wait returns its three series steps and then its Gram pass,
  // each in a cycle of its own. Both amounts are formed from their own context, and the
  // withdrawal, which is known late in the cycle, picks one only at the register.
  logic [         1:0] dec_steps;
  logic [REFUND_W-1:0] dec_amount;
  logic [REFUND_W-1:0] drop_amount;
  ctx_t                refund_ctx;  // checks only
  logic                refund_valid;

  always_comb begin
    if (dec_path_i == PATH_EXACT) begin
      dec_steps = 2'd3;
    end else begin
      dec_steps = 2'(3'd4 - dec_terms_i);
    end
    dec_amount = REFUND_W'(dec_steps) * REFUND_W'(share_sum_i[dec_ctx_i]) * REFUND_W'(S_CYCLES);
    if (drop_pass_i) begin
      drop_amount = REFUND_W'(share_sum_i[drop_ctx_i]) * REFUND_W'(G_CYCLES);
    end else begin
      drop_amount = REFUND_W'(2'd3) * REFUND_W'(share_sum_i[drop_ctx_i]) * REFUND_W'(S_CYCLES);
    end
    refund_ctx   = drop_valid_i ? drop_ctx_i : dec_ctx_i;
    refund_valid = drop_valid_i || (dec_valid_i && (dec_steps != '0) && gram_i[dec_ctx_i]);
  end

  logic                refund_valid_q;
  car_t                refund_car_q;
  logic [REFUND_W-1:0] refund_amount_q;
  logic [ EPOCH_W-1:0] refund_epoch_q;
  logic                refund_current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refund_valid_q  <= 1'b0;
      refund_car_q    <= '0;
      refund_amount_q <= '0;
      refund_epoch_q  <= '0;
      refund_current_q <= 1'b0;
    end else begin
      refund_valid_q   <= refund_valid;
      refund_car_q     <= drop_valid_i ? ctx_car(drop_ctx_i) : ctx_car(dec_ctx_i);
      refund_amount_q  <= drop_valid_i ? drop_amount : dec_amount;
      refund_epoch_q   <= drop_valid_i ? epoch_i[drop_ctx_i] : epoch_i[dec_ctx_i];
      refund_current_q <= drop_valid_i ? current_q[drop_ctx_i] : current_q[dec_ctx_i];
    end
  end

  assign refund_valid_o  = refund_valid_q;
  assign refund_car_o    = refund_car_q;
  assign refund_amount_o = refund_amount_q;
  assign refund_epoch_o  = refund_epoch_q;
  assign refund_current_o = refund_current_q;

  // PRODUCT PASSES OWED
  // A charged product pass never issues once its job is aborted (an abort or a disable) or chol
  // finds the subband singular, which gets zero weights without the array. A pass withdrawn
  // from the prod wait is owed again, and its job is aborted. The context is not filled again
  // while its pass is owed, so its share sum and epoch hold until the return.
  // The due bit is kept until the return is taken, because the job slot can end and take a new
  // job before that.
  logic [NUM_CTX-1:0] owed_q;
  logic [NUM_CTX-1:0] due_q;
  logic [NUM_CTX-1:0] take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      due_q  <= '0;
    end else begin
      for (int unsigned x = 0; x < NUM_CTX; x++) begin
        if ((charge_valid_i && (charge_ctx_i == ctx_t'(x))) ||
            (unissue_valid_i && (unissue_ctx_i == ctx_t'(x)))) begin
          owed_q[x] <= 1'b1;
        end else if ((issue_valid_i && (issue_ctx_i == ctx_t'(x))) || take[x]) begin
          owed_q[x] <= 1'b0;
        end
      end
      due_q <= (due_q | (owed_q & (aborted_i | singular_i))) & ~take;
    end
  end

  assign owed_o = owed_q;

  // RETURNS, one a cycle, lowest context first
  // A context is due at most once per charge and is not charged again before its return, so
  // at most NUM_CTX returns wait and none waits longer than NUM_CTX cycles.
  logic take_valid;
  ctx_t take_ctx;

  bzf_sched_select #(
      .N      (NUM_CTX),
      .KEY_W  (1),
      .WRAPPED(1'b0)
  ) u_take_first (
    .cand_i (due_q),
    .key_i  ('0),
    .valid_o(take_valid),
    .idx_o  (take_ctx)
  );

  always_comb begin
    take = '0;
    take[take_ctx] = take_valid;
  end

  logic                take_valid_q;
  car_t                take_car_q;
  logic [   SUM_W-1:0] take_sum_q;
  logic [ EPOCH_W-1:0] take_epoch_q;
  logic                take_current_q;
  logic                skip_valid_q;
  car_t                skip_car_q;
  logic [REFUND_W-1:0] skip_amount_q;
  logic [ EPOCH_W-1:0] skip_epoch_q;
  logic                skip_current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q  <= 1'b0;
      take_car_q    <= '0;
      take_sum_q    <= '0;
      take_epoch_q  <= '0;
      take_current_q <= 1'b0;
      skip_valid_q  <= 1'b0;
      skip_car_q    <= '0;
      skip_amount_q <= '0;
      skip_epoch_q  <= '0;
      skip_current_q <= 1'b0;
    end else begin
      take_valid_q  <= take_valid;
      take_car_q    <= ctx_car(take_ctx);
      take_sum_q    <= share_sum_i[take_ctx];
      take_epoch_q  <= epoch_i[take_ctx];
      take_current_q <= current_q[take_ctx];
      skip_valid_q  <= take_valid_q;
      skip_car_q    <= take_car_q;
      skip_amount_q <= REFUND_W'(take_sum_q) * REFUND_W'(P_CYCLES);
      skip_epoch_q  <= take_epoch_q;
      skip_current_q <= take_current_q && !cleared[take_car_q];
    end
  end

  assign skip_valid_o  = skip_valid_q;
  assign skip_car_o    = skip_car_q;
  assign skip_amount_o = skip_amount_q;
  assign skip_epoch_o  = skip_epoch_q;
  assign skip_current_o = skip_current_q;

  // CHECKS
  `BZF_ASSERT(a_charge_not_owed, charge_valid_i |-> !owed_q[charge_ctx_i])
  `BZF_ASSERT(a_issue_owed, issue_valid_i |-> owed_q[issue_ctx_i])
  `BZF_ASSERT(a_issue_not_due, issue_valid_i |-> !due_q[issue_ctx_i])
  `BZF_ASSERT(a_due_owed, (due_q & ~owed_q) == '0)
  `BZF_ASSERT(a_unissue_not_owed, unissue_valid_i |-> !owed_q[unissue_ctx_i])
  `BZF_ASSERT(a_unissue_aborted, unissue_valid_i |-> aborted_i[unissue_ctx_i])
  `BZF_ASSERT(a_drop_alone, drop_valid_i |-> !dec_valid_i)
  `BZF_ASSERT(a_take_owed, take_valid |-> owed_q[take_ctx])
  `BZF_ASSERT_KNOWN(a_returns_known, {refund_valid_o, skip_valid_o, owed_o})

  // Clears are counted again in simulation with counters too wide to wrap, and a return is
  // checked to be taken exactly when no clear came between its charge and the cycle it
  // reaches the deficit.
`ifndef SYNTHESIS
  localparam int unsigned COUNT_W = 32;

  logic [NUM_CAR-1:0][COUNT_W-1:0] clear_count_q;
  logic [NUM_CAR-1:0][COUNT_W-1:0] clears_seen;
  logic [NUM_CTX-1:0][COUNT_W-1:0] charge_count_q;
  ctx_t                            refund_ctx_q;
  ctx_t                            take_ctx_q;
  ctx_t                            skip_ctx_q;
  logic                            refund_taken;
  logic                            refund_fresh;
  logic                            skip_taken;
  logic                            skip_fresh;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      clears_seen[c] = clear_count_q[c] + COUNT_W'(cleared[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_count_q  <= '0;
      charge_count_q <= '0;
      refund_ctx_q   <= '0;
      take_ctx_q     <= '0;
      skip_ctx_q     <= '0;
    end else begin
      clear_count_q <= clears_seen;
      if (charge_valid_i) begin
        charge_count_q[charge_ctx_i] <= clears_seen[ctx_car(charge_ctx_i)];
      end
      refund_ctx_q <= refund_ctx;
      take_ctx_q   <= take_ctx;
      skip_ctx_q   <= take_ctx_q;
    end
  end

  assign refund_taken = refund_current_o && (refund_epoch_o == epoch_now_i[refund_car_o]);
  assign refund_fresh = (charge_count_q[refund_ctx_q] == clears_seen[refund_car_o]);
  assign skip_taken   = skip_current_o && (skip_epoch_o == epoch_now_i[skip_car_o]);
  assign skip_fresh   = (charge_count_q[skip_ctx_q] == clears_seen[skip_car_o]);

  `BZF_ASSERT(a_refund_taken_if_fresh, refund_valid_o |-> (refund_taken == refund_fresh))
  `BZF_ASSERT(a_skip_taken_if_fresh, skip_valid_o |-> (skip_taken == skip_fresh))
`endif

endmodule
