// Truncated Neumann-series inverse of the normalized matrix on the MAC array.
module bzf_neu
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,

  // rows of A' from dom
  input  logic          s_valid_i,
  output logic          s_ready_o,
  input  s_row_t        s_i,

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
  output logic          rcp_valid_o,
  input  logic          rcp_ready_i,
  output rcp_req_t      rcp_o,
  input  logic          rcp_resp_valid_i,
  input  rcp_resp_t     rcp_resp_i,

  // X columns into the context
  output logic          aux_req_o,
  output aux_req_t      aux_o,
  input  logic          aux_gnt_i,

  output logic          done_valid_o,
  output sb_t           done_o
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

  typedef struct packed {
    yval_t im;
    yval_t re;
  } cplxy_t;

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

  function automatic logic [V_W-1:0] magnitude(vval_t value);
    return value[V_W-1] ? V_W'(-value) : V_W'(value);
  endfunction

  // Shift right by amount >= 1 with rounding to nearest, ties away from zero.
  function automatic logic signed [MANT_W-1:0] round_sat(yval_t value, logic signed [SH_W-1:0] amount);
    logic signed [Y_W:0] biased;
    logic signed [Y_W:0] shifted;
    logic signed [Y_W:0] limit;
    limit = (Y_W + 1)'((1 << (MANT_W - 1)) - 1);
    if (amount >= $signed(SH_W'(Y_W))) begin
      return '0;
    end
    biased = (Y_W + 1)'(value) + ((Y_W + 1)'(1) <<< (amount - 1)) - (Y_W + 1)'(value[Y_W-1]);
    shifted = biased >>> amount;
    if (shifted > limit) begin
      return MANT_W'(limit);
    end
    if (shifted < -limit) begin
      return MANT_W'(-limit);
    end
    return MANT_W'(shifted);
  endfunction

  function automatic vval_t scale_entry(logic signed [MANT_W-1:0] entry, logic [RECIP_W-1:0] mant);
    vval_t wide_entry;
    vval_t wide_mant;
    wide_entry = V_W'(entry);
    wide_mant = V_W'({1'b0, mant});
    return wide_entry * wide_mant;
  endfunction

  function automatic yval_t scale_value(vval_t value, logic [RECIP_W-1:0] mant);
    yval_t wide_value;
    yval_t wide_mant;
    wide_value = Y_W'(value);
    wide_mant = Y_W'({1'b0, mant});
    return wide_value * wide_mant;
  endfunction

  // CONTROL STATE
  neu_state_e                   state_q;
  sb_t                          sb_q;
  step_t                        terms_q;
  logic [ROW_CNT_W-1:0]         rows_q;  // rows of the subband loaded
  logic [ROW_CNT_W-1:0]         rcp_sent_q;
  logic [ROW_CNT_W-1:0]         rcp_got_q;
  step_t                        done_step_q[GROUPS];  // last X step written back per group
  logic [GRP_W:0]               fill_grp_q;  // next group of X_1
  logic [LAYER_W-1:0]           out_word_q;
  logic                         done_pulse_q;

  // STORAGE
  cplx18_t                      e_q[K][K];  // A' rows with the diagonal cleared
  logic signed [MANT_W-1:0]     diag_q[K];
  logic [RECIP_W-1:0]           dm_q[K];  // D^-1 mantissa
  logic signed [RECIP_EXP_W-1:0] de_q[K];
  cplx18_t                      x_q[2][K][K];  // [step parity][row][column]
  xexp_t                        xe_q[K];  // exponent of each X column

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
  step_t                        step_q;  // array step being issued, 2..terms
  logic                         pass_active_q;
  logic                         pass_tail_q;  // cycle after pass_done, grant still high
  logic [GRP_W-1:0]             issue_grp_q;
  logic [LAYER_W-1:0]           issue_row_q;
  logic                         issue_fire;
  logic                         issue_final;
  logic                         operands_ready;
  logic                         all_steps_done;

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

  // WRITEBACK INPUT: lane capture or X_1 fill into the V register
  cplxv_t                       v_q[CPG][K];  // [column in group][row]
  blen_t                        blen_q[CPG][K];
  logic [GRP_W-1:0]             v_grp_q;
  step_t                        v_step_q;  // step whose X the V register produces
  logic                         fill_active_q;
  logic [LAYER_W-1:0]           fill_row_q;
  logic                         sweep_active_q;
  logic [LAYER_W-1:0]           sweep_row_q;
  logic                         v_free;
  logic                         capture;
  logic                         fill_start;
  logic                         fill_last;
  logic [GRP_W-1:0]             lane_grp;
  step_t                        lane_step;

  assign v_free = !fill_active_q && (!sweep_active_q || (sweep_row_q == LAYER_W'(K - 1)));
  assign lane_ready_o = live_q && v_free;
  assign capture = lane_valid_i && lane_ready_o;
  assign lane_grp = lane_i.tag[GRP_W-1:0];
  assign lane_step = lane_i.tag[7:5];
  assign fill_start = (state_q == ST_RUN) && v_free && !lane_valid_i &&
                      (rcp_got_q == ROW_CNT_W'(K)) && (fill_grp_q < (GRP_W + 1)'(GROUPS));
  assign fill_last = fill_active_q && (fill_row_q == LAYER_W'(K - 1));

  // V = delta * 2^-xe - (E X), exponent xe of the X column read
  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        for (int unsigned i = 0; i < K; i++) begin
          automatic int unsigned col = 32'(lane_grp) * CPG + kk;
          automatic vval_t delta = '0;
          automatic cplxv_t value;
          if (i == col && xe_q[col] <= 0 && xe_q[col] > -xexp_t'(V_W - 1)) begin
            delta = vval_t'(1) <<< (-xe_q[col]);
          end
          value.re = delta - vval_t'(lane_i.sums[kk*K+i].re);
          value.im = -vval_t'(lane_i.sums[kk*K+i].im);
          v_q[kk][i]    <= value;
          blen_q[kk][i] <= bit_length(magnitude(value.re) | magnitude(value.im));
        end
      end
    end else if (fill_active_q) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        automatic int unsigned col = 32'(v_grp_q) * CPG + kk;
        automatic vval_t delta = '0;
        automatic cplxv_t value;
        if (32'(fill_row_q) == col) begin
          delta = vval_t'(1) <<< (-de_q[col]);
        end
        value.re = delta - scale_entry(e_q[fill_row_q][col].re, dm_q[col]);
        value.im = -scale_entry(e_q[fill_row_q][col].im, dm_q[col]);
        v_q[kk][fill_row_q]    <= value;
        blen_q[kk][fill_row_q] <= bit_length(magnitude(value.re) | magnitude(value.im));
      end
    end
  end

  // SWEEP, one row of every group column per cycle
  logic                         s1_valid_q;
  logic                         s1_last_q;
  logic [LAYER_W-1:0]           s1_row_q;
  logic [GRP_W-1:0]             s1_grp_q;
  step_t                        s1_step_q;
  cplxy_t                       s1_y_q[CPG];
  logic signed [SH_W-1:0]       s1_base_q[CPG];  // xe_new - xe_old per column
  logic                         s2_valid_q;
  logic                         s2_last_q;
  logic [LAYER_W-1:0]           s2_row_q;
  logic [GRP_W-1:0]             s2_grp_q;
  step_t                        s2_step_q;
  cplx18_t                      s2_mant_q[CPG];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q  <= 1'b0;
      fill_row_q     <= '0;
      v_grp_q        <= '0;
      v_step_q       <= '0;
      sweep_active_q <= 1'b0;
      sweep_row_q    <= '0;
      s1_valid_q     <= 1'b0;
      s1_last_q      <= 1'b0;
      s1_row_q       <= '0;
      s1_grp_q       <= '0;
      s1_step_q      <= '0;
      s2_valid_q     <= 1'b0;
      s2_last_q      <= 1'b0;
      s2_row_q       <= '0;
      s2_grp_q       <= '0;
      s2_step_q      <= '0;
    end else begin
      if (capture) begin
        v_grp_q  <= lane_grp;
        v_step_q <= lane_step;
      end else if (fill_start) begin
        fill_active_q <= 1'b1;
        fill_row_q    <= '0;
        v_grp_q       <= fill_grp_q[GRP_W-1:0];
        v_step_q      <= step_t'(1);
      end
      if (fill_active_q) begin
        fill_row_q <= fill_row_q + LAYER_W'(1);
        if (fill_last) begin
          fill_active_q <= 1'b0;
        end
      end

      if (capture || fill_last) begin
        sweep_active_q <= 1'b1;
        sweep_row_q    <= '0;
      end else if (sweep_active_q) begin
        sweep_row_q <= sweep_row_q + LAYER_W'(1);
        if (sweep_row_q == LAYER_W'(K - 1)) begin
          sweep_active_q <= 1'b0;
        end
      end

      s1_valid_q <= sweep_active_q;
      s1_last_q  <= sweep_row_q == LAYER_W'(K - 1);
      s1_row_q   <= sweep_row_q;
      s1_grp_q   <= v_grp_q;
      s1_step_q  <= v_step_q;
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
      s2_row_q   <= s1_row_q;
      s2_grp_q   <= s1_grp_q;
      s2_step_q  <= s1_step_q;
    end
  end

  // Products and block exponent. The exponent of a column is picked from the bit
  // lengths of its V entries in the first sweep cycle, before any row is rounded.
  always_ff @(posedge clk_i) begin
    if (sweep_active_q) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        s1_y_q[kk].re <= scale_value(v_q[kk][sweep_row_q].re, dm_q[sweep_row_q]);
        s1_y_q[kk].im <= scale_value(v_q[kk][sweep_row_q].im, dm_q[sweep_row_q]);
      end
      if (sweep_row_q == '0) begin
        for (int unsigned kk = 0; kk < CPG; kk++) begin
          automatic logic [LAYER_W-1:0] col = LAYER_W'(32'(v_grp_q) * CPG + kk);
          automatic xexp_t rel = -xexp_t'(1 << (XE_W - 2));
          automatic xexp_t old_exp = (v_step_q == step_t'(1)) ? xexp_t'(de_q[col]) : xe_q[col];
          automatic xexp_t new_exp;
          for (int unsigned i = 0; i < K; i++) begin
            if (xexp_t'(blen_q[kk][i]) + xexp_t'(de_q[i]) + xexp_t'(1) > rel) begin
              rel = xexp_t'(blen_q[kk][i]) + xexp_t'(de_q[i]) + xexp_t'(1);
            end
          end
          new_exp = old_exp + rel;
          if (new_exp < xexp_t'(de_q[col]) - xexp_t'(CLAMP_BELOW_DIAG)) begin
            new_exp = xexp_t'(de_q[col]) - xexp_t'(CLAMP_BELOW_DIAG);
          end
          s1_base_q[kk] <= SH_W'(new_exp) - SH_W'(old_exp);
          xe_q[col]     <= new_exp;
        end
      end
    end
  end

  // ROUND AND WRITE BACK
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        automatic logic signed [SH_W-1:0] amount = s1_base_q[kk] - SH_W'(de_q[s1_row_q]);
        s2_mant_q[kk].re <= round_sat(s1_y_q[kk].re, amount);
        s2_mant_q[kk].im <= round_sat(s1_y_q[kk].im, amount);
      end
    end
    if (s2_valid_q) begin
      for (int unsigned kk = 0; kk < CPG; kk++) begin
        x_q[s2_step_q[0]][s2_row_q][32'(s2_grp_q)*CPG+kk] <= s2_mant_q[kk];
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
      if (s2_valid_q && s2_last_q) begin
        done_step_q[s2_grp_q] <= s2_step_q;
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
