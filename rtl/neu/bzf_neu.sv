// Truncated Neumann-series inverse of the normalized matrix on the MAC array.
module bzf_neu
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_neu_pkg::*;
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

  localparam int unsigned K = NUM_LAYER;

  typedef enum logic [1:0] {
    ST_LOAD,
    ST_RUN,
    ST_OUT
  } neu_state_e;

  `BZF_ASSERT_INIT(a_neu_groups_even, (K % CPG) == 0 && GROUPS <= 32)
  // A group index selects among exactly GROUPS entries and columns, so the
  // per-group selects stay in bounds.
  `BZF_ASSERT_INIT(a_neu_group_index_range, (1 << GRP_W) == GROUPS)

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
  cplx18_t e_q[K][K];  // conj(E), A' rows with the diagonal cleared
  logic signed [MANT_W-1:0] diag_q[K];
  dmant_t dm_q[K];  // D^-1 mantissa
  dexp_t de_q[K];
  cplx18_t x_q[2][K][K];  // [step parity][row][column]
  xexp_t xe[K];  // exponent of each X column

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
  // E is stored conjugated, as the issue sends it, so that no negation sits
  // before the issue port. The X_1 fill negates the D^-1 digits of the
  // imaginary part instead.
  assign s_ready_o = live_q && (state_q == ST_LOAD);

  // A row is written into E one cycle after it is taken, from a row register, so that the
  // negation carry chain does not follow the row port. Nothing reads E until the
  // reciprocals of every row are back.
  logic                load_valid_q;
  logic  [LAYER_W-1:0] load_row_q;
  krow_t               load_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= s_valid_i && s_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_valid_i && s_ready_o) begin
      load_row_q      <= s_i.row;
      load_data_q     <= s_i.data;
      diag_q[s_i.row] <= s_i.data[s_i.row].re;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_q) begin
      for (int unsigned col = 0; col < K; col++) begin
        e_q[load_row_q][col].re <= (col == 32'(load_row_q)) ? '0 : load_data_q[col].re;
        e_q[load_row_q][col].im <= (col == 32'(load_row_q)) ? '0 : -load_data_q[col].im;
      end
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
  grp_t                issue_grp_q;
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

  // Lane col*K + row multiplies E[row][l] = conj(E[l][row]) by X[l][group column col].
  always_comb begin
    issue_o       = '0;
    issue_o.mode  = ARR_LANE;
    issue_o.first = (issue_row_q == '0);
    issue_o.last  = (issue_row_q == LAYER_W'(K - 1));
    issue_o.shift = '0;
    issue_o.tag   = {step_q, 5'(issue_grp_q)};
    // The group is decoded, so the column read of x_q has a constant index.
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned row = 0; row < K; row++) begin
        issue_o.a[col*K+row] = e_q[issue_row_q][row];
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (issue_grp_q == grp_t'(group)) begin
            issue_o.b[col*K+row] = x_q[~step_q[0]][issue_row_q][group*CPG+col];
          end
        end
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

  // V FORMATION
  logic       fill_start;
  cplxv_t     v           [CPG] [K];
  logic       v_start;
  grp_t       v_grp;
  step_t      v_step;
  logic       sweep_valid;
  sweep_tag_t sweep_tag;
  shamt_t     base        [CPG];
  logic       wb_valid;
  sweep_tag_t wb_tag;
  cplx18_t    wb_mant     [CPG];

  bzf_neu_vform u_vform (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lane_valid_i  (lane_valid_i),
    .lane_ready_o  (lane_ready_o),
    .lane_i        (lane_i),
    .live_i        (live_q),
    .fill_allowed_i((state_q == ST_RUN) && (rcp_got_q == ROW_CNT_W'(K))),
    .fill_pending_i(fill_grp_q < (GRP_W + 1)'(GROUPS)),
    .fill_grp_i    (fill_grp_q[GRP_W-1:0]),
    .fill_start_o  (fill_start),
    .e_i           (e_q),
    .dm_i          (dm_q),
    .de_i          (de_q),
    .xe_i          (xe),
    .v_o           (v),
    .v_start_o     (v_start),
    .v_grp_o       (v_grp),
    .v_step_o      (v_step),
    .sweep_valid_o (sweep_valid),
    .sweep_tag_o   (sweep_tag)
  );

  // BLOCK EXPONENT
  lead_t limit      [K];
  logic  limit_busy;

  bzf_neu_limit u_limit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(rcp_resp_valid_i),
    .row_i  (rcp_resp_i.tag[LAYER_W-1:0]),
    .mant_i (rcp_resp_i.mant),
    .limit_o(limit),
    .busy_o (limit_busy)
  );

  bzf_neu_exp u_exp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(v_start),
    .grp_i  (v_grp),
    .step_i (v_step),
    .v_i    (v),
    .de_i   (de_q),
    .limit_i(limit),
    .base_o (base),
    .xe_o   (xe)
  );

  // SWEEP
  bzf_neu_sweep u_sweep (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .row_valid_i(sweep_valid),
    .row_tag_i  (sweep_tag),
    .v_i        (v),
    .dm_i       (dm_q),
    .de_i       (de_q),
    .base_i     (base),
    .wb_valid_o (wb_valid),
    .wb_tag_o   (wb_tag),
    .wb_mant_o  (wb_mant)
  );

  // WRITE BACK
  always_ff @(posedge clk_i) begin
    if (wb_valid) begin
      for (int unsigned col = 0; col < CPG; col++) begin
        x_q[wb_tag.step[0]][wb_tag.row][32'(wb_tag.grp)*CPG+col] <= wb_mant[col];
      end
    end
  end

  // SUBBAND SEQUENCE
  always_comb begin
    all_steps_done = 1'b1;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (done_step_q[group] != terms_q) begin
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
      for (int unsigned group = 0; group < GROUPS; group++) begin
        done_step_q[group] <= '0;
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
      if (wb_valid && wb_tag.last) begin
        done_step_q[wb_tag.grp] <= wb_tag.step;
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
              for (int unsigned group = 0; group < GROUPS; group++) begin
                done_step_q[group] <= '0;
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
    for (int unsigned row = 0; row < K; row++) begin
      aux_o.data[row] = x_q[terms_q[0]][row][out_word_q];
    end
  end

  assign done_valid_o = done_pulse_q;
  assign done_o = sb_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_neu_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT_HANDSHAKE(a_neu_rcp, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT_HANDSHAKE(a_neu_aux, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT(a_neu_rows_in_order, s_valid_i && s_ready_o |-> 32'(s_i.row) == 32'(rows_q))
  `BZF_ASSERT(a_neu_load_before_read, load_valid_q |-> !issue_valid_o && !fill_start)
  `BZF_ASSERT(a_neu_last_row, s_valid_i && s_ready_o |-> s_i.last == (s_i.row == LAYER_W'(K - 1)))
  `BZF_ASSERT(a_neu_terms_range, s_valid_i && s_ready_o |-> s_i.terms inside {3'd2, 3'd3, 3'd4})
  `BZF_ASSERT(a_neu_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_neu_rcp_positive, rcp_resp_valid_i |-> !rcp_resp_i.err)
  `BZF_ASSERT(a_neu_rcp_expected, rcp_resp_valid_i |-> rcp_got_q < rcp_sent_q)
  `BZF_ASSERT(
      a_neu_lane_expected,
      lane_valid_i && lane_ready_o |-> lane_i.tag[7:5] >= step_t'(2) && lane_i.tag[7:5] <= terms_q)
  `BZF_ASSERT(a_neu_wb_expected, wb_valid |-> state_q == ST_RUN)
  `BZF_ASSERT(a_neu_limits_ready, v_start |-> !limit_busy)
  `BZF_ASSERT_KNOWN(a_neu_valid_known, {s_ready_o, pass_req_o, issue_valid_o, lane_ready_o,
                                        rcp_valid_o, aux_req_o, done_valid_o})
  `BZF_COVER(c_neu_issue_stall, issue_valid_o && !issue_ready_i)
  `BZF_COVER(c_neu_operand_wait, pass_active_q && pass_gnt_i && !operands_ready)

endmodule
