// Truncated Neumann-series inverse of the normalized matrix on the MAC array.
module bzf_neu
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // rows of A' from dom
  input  logic   s_valid_i,
  output logic   s_ready_o,
  input  s_row_t s_i,

  // array client
  output logic          pass_req_o,
  output age_t          pass_age_o,
  input  logic          pass_gnt_i,
  output logic          pass_done_o,
  output logic          issue_valid_o,
  input  logic          issue_ready_i,
  output arr_issue_t    issue_o,
  input  logic          lane_valid_i,
  output logic          lane_ready_o,
  input  arr_lane_res_t lane_i,

  // diagonal reciprocals
  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  // X columns into the context
  output logic     aux_req_o,
  output aux_req_t aux_o,
  input  logic     aux_gnt_i,

  output logic done_valid_o,
  output sb_t  done_o
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned CPG = COLS_PER_GROUP;
  localparam int unsigned GROUPS = K / CPG;
  localparam int unsigned GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned ROW_CNT_W = $clog2(K + 1);
  localparam int unsigned V_W = 50;  // delta term up to 2^48 plus E X below 2^40
  localparam int unsigned Y_W = V_W + RECIP_W;
  localparam int unsigned BLEN_W = $clog2(V_W + 1);
  localparam int unsigned LOW_W = V_W / 2;  // V arithmetic is split in halves
  localparam int unsigned HIGH_W = V_W - LOW_W;
  localparam int unsigned QUADS = K / 4;
  localparam int unsigned XE_W = RECIP_EXP_W + 1;
  localparam int unsigned SH_W = XE_W + 1;
  localparam int signed CLAMP_BELOW_DIAG = 13;  // keeps the delta term inside V_W bits

  typedef logic signed [V_W-1:0] vval_t;
  typedef logic signed [Y_W-1:0] yval_t;
  typedef logic signed [XE_W-1:0] xexp_t;
  typedef logic [BLEN_W-1:0] blen_t;
  typedef logic [2:0] step_t;

  typedef struct packed {
    vval_t im;
    vval_t re;
  } cplxv_t;

  typedef enum logic [1:0] {
    ST_LOAD,
    ST_RUN,
    ST_OUT
  } neu_state_e;

  `BZF_ASSERT_INIT(a_neu_groups_even, (K % CPG) == 0 && GROUPS <= 32)

  // HELPERS
  function automatic blen_t bit_length(logic [V_W-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < V_W; b++) begin
      if (value[b]) begin
        bit_length = blen_t'(b + 1);
      end
    end
  endfunction

  // Shift of a biased value by amount >= 1, then saturation.
  function automatic logic signed [MANT_W-1:0] shift_sat(
      logic signed [Y_W:0] biased, logic signed [SH_W-1:0] amount, logic underflow);
    logic signed [Y_W:0] shifted;
    logic signed [Y_W:0] limit;
    limit   = (Y_W + 1)'((1 << (MANT_W - 1)) - 1);
    shifted = biased >>> amount;
    if (underflow) begin
      return '0;
    end
    if (shifted > limit) begin
      return MANT_W'(limit);
    end
    if (shifted < -limit) begin
      return MANT_W'(-limit);
    end
    return MANT_W'(shifted);
  endfunction

  // Bit length of |value| without a negation: the length of the complement of a
  // negative value, plus one when that complement is all ones below its top bit.
  function automatic blen_t abs_length(vval_t value);
    logic [V_W-1:0] folded;
    logic           ones;
    folded = value[V_W-1] ? ~value : value;
    ones   = 1'b1;
    for (int unsigned b = 1; b < V_W; b++) begin
      if (folded[b] && !folded[b-1]) begin
        ones = 1'b0;
      end
    end
    return bit_length(folded) + blen_t'(value[V_W-1] && ones);
  endfunction

  function automatic xexp_t larger(xexp_t first, xexp_t second);
    return (second > first) ? second : first;
  endfunction

  // Largest of the quad maxima, at least the floor of the exponent range
  function automatic xexp_t quad_max(xexp_t values[QUADS]);
    xexp_t best[QUADS];
    for (int unsigned q = 0; q < QUADS; q++) begin
      best[q] = values[q];
    end
    for (int unsigned span = 1; span < QUADS; span = span * 2) begin
      for (int unsigned q = 0; q + span < QUADS; q = q + 2 * span) begin
        best[q] = larger(best[q], best[q+span]);
      end
    end
    return larger(-xexp_t'(1 << (XE_W - 2)), best[0]);
  endfunction

  function automatic vval_t scale_entry(logic signed [MANT_W-1:0] entry, logic [RECIP_W-1:0] mant);
    vval_t wide_entry;
    vval_t wide_mant;
    wide_entry = V_W'(entry);
    wide_mant  = V_W'({1'b0, mant});
    return wide_entry * wide_mant;
  endfunction

  // CONTROL STATE
  neu_state_e state_q;
  sb_t sb_q;
  step_t terms_q;
  logic [ROW_CNT_W-1:0] rows_q;  // rows of the subband loaded
  logic [ROW_CNT_W-1:0] rcp_sent_q;
  logic [ROW_CNT_W-1:0] rcp_got_q;
  step_t done_step_q[GROUPS];  // last X step written back per group
  logic [GRP_W:0] fill_grp_q;  // next group of X_1
  logic [LAYER_W-1:0] out_word_q;
  logic done_pulse_q;

  // STORAGE
  cplx18_t e_q[K][K];  // A' rows with the diagonal cleared
  logic signed [MANT_W-1:0] diag_q[K];
  logic [RECIP_W-1:0] dm_q[K];  // D^-1 mantissa
  logic signed [RECIP_EXP_W-1:0] de_q[K];
  cplx18_t x_q[2][K][K];  // [step parity][row][column]
  xexp_t xe_q[K];  // exponent of each X column

  // Readies stay low until the first cycle out of reset.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // LOAD
  assign s_ready_o = live_q && (state_q == ST_LOAD);

  always_ff @(posedge clk_i) begin
    if (s_valid_i && s_ready_o) begin
      for (int unsigned c = 0; c < K; c++) begin
        e_q[s_i.row][c] <= (c == 32'(s_i.row)) ? '0 : s_i.data[c];
      end
      diag_q[s_i.row] <= s_i.data[s_i.row].re;
    end
  end

  // RECIPROCAL REQUESTS, one per loaded row
  assign rcp_valid_o = (state_q != ST_OUT) && (rcp_sent_q < rows_q);
  assign rcp_o.op = RCP_INV;
  assign rcp_o.mant = (RECIP_W + 1)'(diag_q[rcp_sent_q[LAYER_W-1:0]]);
  assign rcp_o.exp = '0;
  assign rcp_o.tag = tag_t'(rcp_sent_q[LAYER_W-1:0]);

  always_ff @(posedge clk_i) begin
    if (rcp_resp_valid_i) begin
      dm_q[rcp_resp_i.tag[LAYER_W-1:0]] <= rcp_resp_i.mant;
      de_q[rcp_resp_i.tag[LAYER_W-1:0]] <= rcp_resp_i.exp;
    end
  end

  // ISSUE CONTROL
  step_t               step_q;  // array step being issued, 2..terms
  logic                pass_active_q;
  logic                pass_tail_q;  // cycle after pass_done, grant still high
  logic  [  GRP_W-1:0] issue_grp_q;
  logic  [LAYER_W-1:0] issue_row_q;
  logic                issue_fire;
  logic                issue_final;
  logic                operands_ready;
  logic                all_steps_done;

  assign pass_age_o = sb_q.age;
  assign pass_req_o = (state_q == ST_RUN) && (step_q <= terms_q) && !pass_active_q &&
                      !pass_tail_q && (done_step_q[0] == step_q - step_t'(1));
  assign operands_ready = (done_step_q[issue_grp_q] == step_q - step_t'(1));
  assign issue_valid_o = pass_active_q && pass_gnt_i && operands_ready;
  assign issue_fire = issue_valid_o && issue_ready_i;
  assign issue_final = (issue_grp_q == GRP_W'(GROUPS - 1)) && (issue_row_q == LAYER_W'(K - 1));
  assign pass_done_o = issue_fire && issue_final;

  // lane kk*K + i multiplies E[i][l] = conj(E[l][i]) by X[l][group column kk]
  always_comb begin
    issue_o = '0;
    issue_o.mode = ARR_LANE;
    issue_o.first = (issue_row_q == '0);
    issue_o.last = (issue_row_q == LAYER_W'(K - 1));
    issue_o.shift = '0;
    issue_o.tag = {step_q, 5'(issue_grp_q)};
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      for (int unsigned i = 0; i < K; i++) begin
        issue_o.a[kk*K+i].re = e_q[issue_row_q][i].re;
        issue_o.a[kk*K+i].im = -e_q[issue_row_q][i].im;
        issue_o.b[kk*K+i] = x_q[~step_q[0]][issue_row_q][32'(issue_grp_q)*CPG+kk];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= step_t'(2);
      pass_active_q <= 1'b0;
      pass_tail_q   <= 1'b0;
      issue_grp_q   <= '0;
      issue_row_q   <= '0;
    end else begin
      pass_tail_q <= pass_done_o;
      if (state_q == ST_LOAD) begin
        step_q <= step_t'(2);
      end
      if (pass_req_o && pass_gnt_i) begin
        pass_active_q <= 1'b1;
        issue_grp_q   <= '0;
        issue_row_q   <= '0;
      end
      if (issue_fire) begin
        if (issue_row_q == LAYER_W'(K - 1)) begin
          issue_row_q <= '0;
          issue_grp_q <= issue_grp_q + GRP_W'(1);
        end else begin
          issue_row_q <= issue_row_q + LAYER_W'(1);
        end
        if (issue_final) begin
          pass_active_q <= 1'b0;
          step_q        <= step_q + step_t'(1);
        end
      end
    end
  end

  // WRITEBACK INPUT: lane capture or X_1 fill into the raw register
  // The raw register holds E X (or E D^-1 for X_1) and V = delta - raw is formed
  // one cycle later, so no arithmetic sits behind the lane port.
  cplxv_t raw_q[CPG][K];  // [column in group][row]
  vval_t delta_q[CPG];  // delta term of each column
  logic [LAYER_W-1:0] diag_row_q[CPG];  // row that takes the delta term
  logic [GRP_W-1:0] raw_grp_q;
  step_t raw_step_q;
  logic fill_active_q;
  logic [LAYER_W-1:0] fill_row_q;
  logic fill_pipe_q;  // a fill product is in flight
  logic fill_pipe_last_q;
  logic [LAYER_W-1:0] fill_pipe_row_q;
  cplx18_t fill_entry_q[CPG];
  logic [RECIP_W-1:0] fill_mant_q[CPG];
  logic raw_done_q;  // raw complete, low halves of V formed
  logic v_high_q;  // high halves formed, V written whole
  logic borrow_q[CPG][K][2];  // [column][row][re, im]
  logic [LOW_W-1:0] v_low_q[CPG][K][2];
  logic v_free;
  logic capture;
  logic fill_start;
  logic raw_done;
  logic [GRP_W-1:0] lane_grp;
  step_t lane_step;

  // V register and the sweep over it
  cplxv_t v_q[CPG][K];
  logic [GRP_W-1:0] v_grp_q;
  step_t v_step_q;  // step whose X the V register produces
  logic sweep_active_q;
  logic [LAYER_W-1:0] sweep_row_q;

  // A group may be captured while the sweep reads row K-3, because V is written
  // only at the end of the second cycle after, once row K-1 has been read.
  assign v_free = !fill_active_q && !fill_pipe_q && !raw_done_q && !v_high_q &&
                  (!sweep_active_q || (sweep_row_q >= LAYER_W'(K - 3)));
  assign lane_ready_o = live_q && v_free;
  assign capture = lane_valid_i && lane_ready_o;
  assign lane_grp = lane_i.tag[GRP_W-1:0];
  assign lane_step = lane_i.tag[7:5];
  assign fill_start = (state_q == ST_RUN) && v_free && !lane_valid_i &&
                      (rcp_got_q == ROW_CNT_W'(K)) && (fill_grp_q < (GRP_W + 1)'(GROUPS));
  assign raw_done = capture || (fill_pipe_q && fill_pipe_last_q);

  // Lane sums, delta - E X_j later
  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        automatic logic [LAYER_W-1:0] col = LAYER_W'(32'(lane_grp) * CPG + kk);
        delta_q[kk]    <= '0;
        diag_row_q[kk] <= col;
        if (xe_q[col] <= 0 && xe_q[col] > -xexp_t'(V_W - 1)) begin
          delta_q[kk] <= vval_t'(1) <<< (-xe_q[col]);
        end
        for (int unsigned i = 0; i < K; i++) begin
          raw_q[kk][i].re <= vval_t'(lane_i.sums[kk*K+i].re);
          raw_q[kk][i].im <= vval_t'(lane_i.sums[kk*K+i].im);
        end
      end
    end else begin
      if (fill_start) begin
        for (int unsigned kk = 0; kk < CPG; kk++) begin
          automatic logic [LAYER_W-1:0] col = LAYER_W'(32'(fill_grp_q[GRP_W-1:0]) * CPG + kk);
          delta_q[kk]    <= vval_t'(1) <<< (-de_q[col]);
          diag_row_q[kk] <= col;
        end
      end
      if (fill_pipe_q) begin
        for (int unsigned kk = 0; kk < CPG; kk++) begin
          raw_q[kk][fill_pipe_row_q].re <= scale_entry(fill_entry_q[kk].re, fill_mant_q[kk]);
          raw_q[kk][fill_pipe_row_q].im <= scale_entry(fill_entry_q[kk].im, fill_mant_q[kk]);
        end
      end
    end
  end

  // Fill operands, E[row][col] and D^-1 of the column
  always_ff @(posedge clk_i) begin
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      automatic logic [LAYER_W-1:0] col = LAYER_W'(32'(raw_grp_q) * CPG + kk);
      fill_entry_q[kk] <= e_q[fill_row_q][col];
      fill_mant_q[kk]  <= dm_q[col];
    end
  end

  // V = delta * 2^-xe - (E X), exponent xe of the X column read. The subtraction
  // takes two cycles, low halves first, to keep its borrow chain short, and V is
  // written whole in the second.
  always_ff @(posedge clk_i) begin
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      for (int unsigned i = 0; i < K; i++) begin
        automatic vval_t delta = (LAYER_W'(i) == diag_row_q[kk]) ? delta_q[kk] : '0;
        automatic logic [LOW_W:0] low_re;
        automatic logic [LOW_W:0] low_im;
        low_re = {1'b0, delta[LOW_W-1:0]} - {1'b0, raw_q[kk][i].re[LOW_W-1:0]};
        low_im = -{1'b0, raw_q[kk][i].im[LOW_W-1:0]};
        if (raw_done_q) begin
          v_low_q[kk][i][0]  <= low_re[LOW_W-1:0];
          v_low_q[kk][i][1]  <= low_im[LOW_W-1:0];
          borrow_q[kk][i][0] <= low_re[LOW_W];
          borrow_q[kk][i][1] <= low_im[LOW_W];
        end
        if (v_high_q) begin
          v_q[kk][i].re <= {
            delta[V_W-1:LOW_W] - raw_q[kk][i].re[V_W-1:LOW_W] - HIGH_W'(borrow_q[kk][i][0]),
            v_low_q[kk][i][0]
          };
          v_q[kk][i].im <= {
            -raw_q[kk][i].im[V_W-1:LOW_W] - HIGH_W'(borrow_q[kk][i][1]), v_low_q[kk][i][1]
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q    <= 1'b0;
      fill_row_q       <= '0;
      fill_pipe_q      <= 1'b0;
      fill_pipe_last_q <= 1'b0;
      fill_pipe_row_q  <= '0;
      raw_grp_q        <= '0;
      raw_step_q       <= '0;
      raw_done_q       <= 1'b0;
      v_high_q         <= 1'b0;
      v_grp_q          <= '0;
      v_step_q         <= '0;
      sweep_active_q   <= 1'b0;
      sweep_row_q      <= '0;
    end else begin
      if (capture) begin
        raw_grp_q  <= lane_grp;
        raw_step_q <= lane_step;
      end else if (fill_start) begin
        fill_active_q <= 1'b1;
        fill_row_q    <= '0;
        raw_grp_q     <= fill_grp_q[GRP_W-1:0];
        raw_step_q    <= step_t'(1);
      end
      if (fill_active_q) begin
        fill_row_q <= fill_row_q + LAYER_W'(1);
        if (fill_row_q == LAYER_W'(K - 1)) begin
          fill_active_q <= 1'b0;
        end
      end
      fill_pipe_q      <= fill_active_q;
      fill_pipe_last_q <= fill_row_q == LAYER_W'(K - 1);
      fill_pipe_row_q  <= fill_row_q;

      raw_done_q       <= raw_done;
      v_high_q         <= raw_done_q;
      if (v_high_q) begin
        v_grp_q        <= raw_grp_q;
        v_step_q       <= raw_step_q;
        sweep_active_q <= 1'b1;
        sweep_row_q    <= '0;
      end else if (sweep_active_q) begin
        sweep_row_q <= sweep_row_q + LAYER_W'(1);
        if (sweep_row_q == LAYER_W'(K - 1)) begin
          sweep_active_q <= 1'b0;
        end
      end
    end
  end

  // BLOCK EXPONENT
  // Five stages from the first sweep cycle: bit lengths, exponents of the rows,
  // maxima of four rows, maximum, new column exponent. The sweep reaches rounding
  // just as the new shift is ready.
  blen_t blen_q[CPG][K];
  xexp_t rel_row_q[CPG][K];  // bit length + D^-1 exponent + 1
  xexp_t rel_quad_q[CPG][QUADS];
  xexp_t rel_q[CPG];
  logic signed [SH_W-1:0] base_q[CPG];  // xe_new - xe_old per column
  logic [4:0] exp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= '0;
    end else begin
      exp_valid_q <= {exp_valid_q[3:0], v_high_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      for (int unsigned i = 0; i < K; i++) begin
        automatic blen_t length_re = abs_length(v_q[kk][i].re);
        automatic blen_t length_im = abs_length(v_q[kk][i].im);
        blen_q[kk][i]    <= (length_im > length_re) ? length_im : length_re;
        rel_row_q[kk][i] <= xexp_t'(blen_q[kk][i]) + xexp_t'(de_q[i]) + xexp_t'(1);
      end
      for (int unsigned q = 0; q < QUADS; q++) begin
        rel_quad_q[kk][q] <= larger(
            larger(
                rel_row_q[kk][4*q], rel_row_q[kk][4*q+1]
            ),
            larger(
                rel_row_q[kk][4*q+2], rel_row_q[kk][4*q+3])
        );
      end
      rel_q[kk] <= quad_max(rel_quad_q[kk]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (exp_valid_q[4]) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        automatic logic [LAYER_W-1:0] col = LAYER_W'(32'(v_grp_q) * CPG + kk);
        automatic xexp_t old_exp = (v_step_q == step_t'(1)) ? xexp_t'(de_q[col]) : xe_q[col];
        automatic xexp_t new_exp = old_exp + rel_q[kk];
        if (new_exp < xexp_t'(de_q[col]) - xexp_t'(CLAMP_BELOW_DIAG)) begin
          new_exp = xexp_t'(de_q[col]) - xexp_t'(CLAMP_BELOW_DIAG);
        end
        base_q[kk] <= SH_W'(new_exp) - SH_W'(old_exp);
        xe_q[col]  <= new_exp;
      end
    end
  end

  // SWEEP, one row of every group column per cycle
  // Stages: operands, partial products, product, two of delay, shift amount,
  // rounding add, shift and saturation, write.
  localparam int unsigned NUM_STAGES = 9;
  localparam int unsigned PART_W = HIGH_W + RECIP_W + 1;

  typedef struct packed {
    logic               last;
    logic [LAYER_W-1:0] row;
    logic [GRP_W-1:0]   grp;
    step_t              step;
  } sweep_tag_t;

  logic [NUM_STAGES-1:1] wb_valid_q;
  sweep_tag_t wb_tag_q[NUM_STAGES-1:1];
  vval_t op_q[CPG][2];  // [column][re, im]
  logic [RECIP_W-1:0] op_mant_q;
  logic signed [RECIP_EXP_W-1:0] op_exp_q;
  logic signed [PART_W-1:0] part_high_q[CPG][2];
  logic [LOW_W+RECIP_W-1:0] part_low_q[CPG][2];
  logic signed [RECIP_EXP_W-1:0] part_exp_q;
  yval_t prod_q[CPG][2];
  logic signed [RECIP_EXP_W-1:0] prod_exp_q;
  yval_t hold_q[2][CPG][2];
  logic signed [RECIP_EXP_W-1:0] hold_exp_q[2];
  yval_t shift_in_q[CPG][2];
  logic signed [Y_W:0] round_bit_q[CPG];
  logic signed [SH_W-1:0] amount_q[CPG];
  logic underflow_q[CPG];
  logic signed [Y_W:0] biased_q[CPG][2];
  logic signed [SH_W-1:0] biased_amount_q[CPG];
  logic biased_underflow_q[CPG];
  cplx18_t mant_q[CPG];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
      for (int unsigned s = 1; s < NUM_STAGES; s++) begin
        wb_tag_q[s] <= '0;
      end
    end else begin
      wb_valid_q <= {wb_valid_q[NUM_STAGES-2:1], sweep_active_q};
      wb_tag_q[1] <= '{
          last: sweep_row_q == LAYER_W'(K - 1),
          row: sweep_row_q,
          grp: v_grp_q,
          step: v_step_q
      };
      for (int unsigned s = 2; s < NUM_STAGES; s++) begin
        wb_tag_q[s] <= wb_tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // operands
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      op_q[kk][0] <= v_q[kk][sweep_row_q].re;
      op_q[kk][1] <= v_q[kk][sweep_row_q].im;
    end
    op_mant_q <= dm_q[sweep_row_q];
    op_exp_q  <= de_q[sweep_row_q];

    // partial products, V = high * 2^LOW_W + low
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        part_high_q[kk][p] <= PART_W'($signed(
            op_q[kk][p][V_W-1:LOW_W]
        )) * PART_W'($signed(
            {1'b0, op_mant_q}
        ));
        part_low_q[kk][p]  <= (LOW_W + RECIP_W)'(op_q[kk][p][LOW_W-1:0]) *
                              (LOW_W + RECIP_W)'(op_mant_q);
      end
    end
    part_exp_q <= op_exp_q;

    // product
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        prod_q[kk][p] <= (Y_W'(part_high_q[kk][p]) <<< LOW_W) + Y_W'(part_low_q[kk][p]);
      end
    end
    prod_exp_q    <= part_exp_q;

    // Two stages of delay so that the first row meets the new column exponent.
    hold_q[0]     <= prod_q;
    hold_exp_q[0] <= prod_exp_q;
    hold_q[1]     <= hold_q[0];
    hold_exp_q[1] <= hold_exp_q[0];

    // shift amount and rounding bit
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      automatic logic signed [SH_W-1:0] amount = base_q[kk] - SH_W'(hold_exp_q[1]);
      amount_q[kk]    <= amount;
      underflow_q[kk] <= amount >= $signed(SH_W'(Y_W));
      round_bit_q[kk] <= (Y_W + 1)'(1) <<< (amount - 1);
    end
    shift_in_q <= hold_q[1];

    // Rounding to nearest, ties away from zero.
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        biased_q[kk][p] <= (Y_W + 1)'(shift_in_q[kk][p]) + round_bit_q[kk] -
                           (Y_W + 1)'(shift_in_q[kk][p][Y_W-1]);
      end
      biased_amount_q[kk]    <= amount_q[kk];
      biased_underflow_q[kk] <= underflow_q[kk];
    end

    // shift and saturation
    for (int unsigned kk = 0; kk < CPG; kk++) begin
      mant_q[kk].re <= shift_sat(biased_q[kk][0], biased_amount_q[kk], biased_underflow_q[kk]);
      mant_q[kk].im <= shift_sat(biased_q[kk][1], biased_amount_q[kk], biased_underflow_q[kk]);
    end
  end

  // WRITE BACK
  always_ff @(posedge clk_i) begin
    if (wb_valid_q[NUM_STAGES-1]) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        x_q[wb_tag_q[NUM_STAGES-1].step[0]][wb_tag_q[NUM_STAGES-1].row]
           [32'(wb_tag_q[NUM_STAGES-1].grp)*CPG+kk] <= mant_q[kk];
      end
    end
  end

  // SUBBAND SEQUENCE
  always_comb begin
    all_steps_done = 1'b1;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (done_step_q[g] != terms_q) begin
        all_steps_done = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_LOAD;
      sb_q         <= '0;
      terms_q      <= step_t'(2);
      rows_q       <= '0;
      rcp_sent_q   <= '0;
      rcp_got_q    <= '0;
      fill_grp_q   <= '0;
      out_word_q   <= '0;
      done_pulse_q <= 1'b0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        done_step_q[g] <= '0;
      end
    end else begin
      done_pulse_q <= 1'b0;
      if (rcp_valid_o && rcp_ready_i) begin
        rcp_sent_q <= rcp_sent_q + ROW_CNT_W'(1);
      end
      if (rcp_resp_valid_i) begin
        rcp_got_q <= rcp_got_q + ROW_CNT_W'(1);
      end
      if (fill_start) begin
        fill_grp_q <= fill_grp_q + (GRP_W + 1)'(1);
      end
      if (wb_valid_q[NUM_STAGES-1] && wb_tag_q[NUM_STAGES-1].last) begin
        done_step_q[wb_tag_q[NUM_STAGES-1].grp] <= wb_tag_q[NUM_STAGES-1].step;
      end

      unique case (state_q)
        ST_LOAD: begin
          if (s_valid_i) begin
            rows_q  <= rows_q + ROW_CNT_W'(1);
            sb_q    <= s_i.sb;
            terms_q <= s_i.terms;
            if (s_i.last) begin
              state_q <= ST_RUN;
            end
          end
        end
        ST_RUN: begin
          if (all_steps_done) begin
            state_q    <= ST_OUT;
            out_word_q <= '0;
          end
        end
        ST_OUT: begin
          if (aux_gnt_i) begin
            out_word_q <= out_word_q + LAYER_W'(1);
            if (out_word_q == LAYER_W'(K - 1)) begin
              state_q      <= ST_LOAD;
              done_pulse_q <= 1'b1;
              rows_q       <= '0;
              rcp_sent_q   <= '0;
              rcp_got_q    <= '0;
              fill_grp_q   <= '0;
              for (int unsigned g = 0; g < GROUPS; g++) begin
                done_step_q[g] <= '0;
              end
            end
          end
        end
        default: state_q <= ST_LOAD;
      endcase
    end
  end

  // OUTPUT, word k holds column k of the last X
  assign aux_req_o = (state_q == ST_OUT);
  always_comb begin
    aux_o      = '0;
    aux_o.we   = 1'b1;
    aux_o.car  = sb_q.car;
    aux_o.ctx  = sb_q.ctx;
    aux_o.word = out_word_q;
    for (int unsigned i = 0; i < K; i++) begin
      aux_o.data[i] = x_q[terms_q[0]][i][out_word_q];
    end
  end

  assign done_valid_o = done_pulse_q;
  assign done_o = sb_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_neu_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT_HANDSHAKE(a_neu_rcp, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT_HANDSHAKE(a_neu_aux, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT(a_neu_rows_in_order, s_valid_i && s_ready_o |-> 32'(s_i.row) == 32'(rows_q))
  `BZF_ASSERT(a_neu_last_row, s_valid_i && s_ready_o |-> s_i.last == (s_i.row == LAYER_W'(K - 1)))
  `BZF_ASSERT(a_neu_terms_range, s_valid_i && s_ready_o |-> s_i.terms inside {3'd2, 3'd3, 3'd4})
  `BZF_ASSERT(a_neu_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_neu_rcp_positive, rcp_resp_valid_i |-> !rcp_resp_i.err)
  `BZF_ASSERT(a_neu_lane_expected, capture |-> lane_step >= step_t'(2) && lane_step <= terms_q)
  `BZF_ASSERT(a_neu_no_fill_overlap, !(capture && fill_active_q))
  `BZF_ASSERT_KNOWN(a_neu_valid_known, {s_ready_o, pass_req_o, issue_valid_o, lane_ready_o,
                                        rcp_valid_o, aux_req_o, done_valid_o})
  `BZF_COVER(c_neu_issue_stall, issue_valid_o && !issue_ready_i)
  `BZF_COVER(c_neu_operand_wait, pass_active_q && pass_gnt_i && !operands_ready)

endmodule
