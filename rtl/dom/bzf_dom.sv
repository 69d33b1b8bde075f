// Dominance check of A', path and term choice, and the reported ratio r.
module bzf_dom
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_dom_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input job_table_t jobs_i,

  // A' rows from gram
  input  logic   a_valid_i,
  output logic   a_ready_o,
  input  a_row_t a_i,

  // reciprocal unit
  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  // series rows to neu
  output logic   s_valid_o,
  input  logic   s_ready_i,
  output s_row_t s_o,

  // exact path rows to the aux area
  output logic     aux_req_o,
  output aux_req_t aux_o,
  input  logic     aux_gnt_i,

  // decision
  output logic     dec_valid_o,
  output dom_dec_t dec_o
);

  `include "bzf_assert.svh"

  typedef enum logic [2:0] {
    D_RECV,
    D_EVAL,
    D_RUN,
    D_DONE
  } dom_state_e;

  dom_state_e                          state_q;
  sb_t                                 sb_q;
  tvec_t                               tshift_q;
  krow_t                               row_q                            [NUM_LAYER];
  logic       [COUNT_W-1:0]            recv_count_q;
  logic                                a_fire;
  logic       [NUM_THR-1:0][THR_W-1:0] thr_q;  // of the subband in sb_q

  assign a_ready_o = (state_q == D_RECV);
  assign a_fire    = a_valid_i && a_ready_o;

  // Thresholds are registered to keep the job table select out of the multiply
  // cycle. The first product needs them two cycles after sb_q loads.
  always_ff @(posedge clk_i) begin
    thr_q[0] <= jobs_i[sb_q.car][sb_q.jslot].thr1;
    thr_q[1] <= jobs_i[sb_q.car][sb_q.jslot].thr2;
    thr_q[2] <= jobs_i[sb_q.car][sb_q.jslot].thr3;
  end

  // ROW EVALUATION
  logic                       cmp_valid;
  logic        [ LAYER_W-1:0] cmp_row;
  logic        [ROWSUM_W-1:0] cmp_rowsum;
  logic signed [  MANT_W-1:0] cmp_diag_mant;
  logic        [  DIST_W-1:0] cmp_spread;
  logic                       row_ge_one;
  logic        [ NUM_THR-1:0] row_ge_thr;

  bzf_dom_eval u_eval (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .a_fire_i       (a_fire),
    .row_i          (a_i.row),
    .data_i         (a_i.data),
    .tshift_i       (a_i.tshift),
    .thr_i          (thr_q),
    .cmp_valid_o    (cmp_valid),
    .cmp_row_o      (cmp_row),
    .cmp_rowsum_o   (cmp_rowsum),
    .cmp_diag_mant_o(cmp_diag_mant),
    .cmp_spread_o   (cmp_spread),
    .row_ge_one_o   (row_ge_one),
    .row_ge_thr_o   (row_ge_thr)
  );

  // ROW RESULTS
  logic                       any_ge_one_q;
  logic        [ NUM_THR-1:0] any_ge_thr_q;
  logic        [ COUNT_W-1:0] eval_count_q;
  logic        [ROWSUM_W-1:0] rowsum_q     [NUM_LAYER];
  logic signed [  MANT_W-1:0] diag_mant_q  [NUM_LAYER];
  logic        [  DIST_W-1:0] dist_q       [NUM_LAYER];

  always_ff @(posedge clk_i) begin
    if (cmp_valid) begin
      rowsum_q[cmp_row]    <= cmp_rowsum;
      diag_mant_q[cmp_row] <= cmp_diag_mant;
      dist_q[cmp_row]      <= cmp_spread;
    end
  end

  // DECISION
  path_e       path_q;
  logic  [2:0] terms_q;
  path_e       path_d;
  logic  [2:0] terms_d;

  // First row of the table that holds, so a ratio at a threshold takes the costlier work.
  always_comb begin
    if (any_ge_one_q) begin
      path_d  = PATH_EXACT;
      terms_d = 3'd0;
    end else if (!any_ge_thr_q[0]) begin
      path_d  = PATH_SERIES;
      terms_d = 3'd2;
    end else if (!any_ge_thr_q[1]) begin
      path_d  = PATH_SERIES;
      terms_d = 3'd3;
    end else if (!any_ge_thr_q[2]) begin
      path_d  = PATH_SERIES;
      terms_d = 3'd4;
    end else begin
      path_d  = PATH_EXACT;
      terms_d = 3'd0;
    end
  end

  // RECIPROCAL REQUESTS
  logic [COUNT_W-1:0] req_count_q;
  logic [LAYER_W-1:0] req_row;

  assign req_row     = req_count_q[LAYER_W-1:0];
  assign rcp_valid_o = (state_q == D_RUN) && (req_count_q < COUNT_W'(NUM_LAYER));

  always_comb begin
    rcp_o      = '0;
    rcp_o.op   = RCP_INV;
    rcp_o.mant = (RECIP_W + 1)'(diag_mant_q[req_row]);
    rcp_o.exp  = RECIP_EXP_W'(dist_q[req_row]);
    rcp_o.tag  = tag_t'(req_row);
  end

  // RATIO PIPELINE
  // r_i = rowsum_i * mant * 2^(exp + 12) in UQ4.12. The row sum is cut to a window of
  // WIN_W bits below its top nonzero nibble, at least 17 significant bits, so its product
  // with the 18-bit mantissa is formed from 3-bit slices in four stages. The rows of each
  // slice pair are compressed to carry-save form in the first stage and added in the
  // second, to keep carry chains out of the cycle that fans out the mantissa bits.
  logic        [        COUNT_W-1:0] resp_count_q;
  logic                              m0_valid_q;
  logic        [  NUM_NIB*NIB_W-1:0] m0_sum_q;
  logic        [        RECIP_W-1:0] m0_mant_q;
  logic signed [    RECIP_EXP_W-1:0] m0_exp_q;
  logic                              m0_err_q;
  logic        [        NUM_NIB-1:0] nib_nonzero;
  logic        [          OFS_W-1:0] win_offset;
  logic                              w1_valid_q;
  logic        [          WIN_W-1:0] w1_window_q;
  logic        [        RECIP_W-1:0] w1_mant_q;
  logic signed [          QSH_W-1:0] w1_shift_q;
  logic                              w1_err_q;
  logic        [     MUL_STAGES-1:0] k_valid_q;
  logic signed [          QSH_W-1:0] k_shift_q    [MUL_STAGES];
  logic        [     MUL_STAGES-1:0] k_err_q;
  pair_cs_t                          k_pair_cs    [         3];
  pair_cs_t                          k_pair_cs_q  [         3];
  logic        [         PAIR_W-1:0] k_pair_q     [         3];
  logic        [WIN_W+4*SLICE_W-1:0] k_low_q;
  logic        [WIN_W+2*SLICE_W-1:0] k_high_q;
  logic        [         PROD_W-1:0] m2_prod_q;
  logic                              m3_valid_q;
  logic        [            Z_W-1:0] m3_z_q;
  logic                              m3_ovf_q;
  logic                              m4_valid_q;
  logic        [        RATIO_W-1:0] m4_ratio_q;
  logic        [         WIDE_W-1:0] m2_wide;
  logic                              m2_ovf;
  logic        [              Z_W:0] m3_rounded;
  logic        [        RATIO_W-1:0] m3_ratio;
  logic        [        RATIO_W-1:0] ratio_q;

  always_comb begin
    for (int unsigned nib = 0; nib < NUM_NIB; nib++) begin
      nib_nonzero[nib] = |m0_sum_q[nib*NIB_W+:NIB_W];
    end
    win_offset = '0;
    for (int unsigned nib = WIN_W / NIB_W; nib < NUM_NIB; nib++) begin
      if (nib_nonzero[nib]) begin
        win_offset = OFS_W'((nib + 1) * NIB_W - WIN_W);
      end
    end
  end

  // SLICE PAIR ROWS
  always_comb begin
    for (int unsigned pair = 0; pair < 3; pair++) begin
      logic [2*SLICE_W-1:0] digit;
      logic [PAIR_W-1:0] rows[2*SLICE_W];
      pair_cs_t first;
      pair_cs_t second;
      pair_cs_t third;
      digit = (2 * SLICE_W)'((SLICE_W * SLICES)'(w1_mant_q) >> (pair * 2 * SLICE_W));
      for (int unsigned bit_index = 0; bit_index < 2 * SLICE_W; bit_index++) begin
        rows[bit_index] = digit[bit_index] ? PAIR_W'(w1_window_q) << bit_index : '0;
      end
      first = compress(rows[0], rows[1], rows[2]);
      second = compress(rows[3], rows[4], rows[5]);
      third = compress(first.sum, first.carry, second.sum);
      k_pair_cs[pair] = compress(third.sum, third.carry, second.carry);
    end
  end

  // A negative shift means the ratio is at least 2^16 before rounding.
  always_comb begin
    m2_wide = '0;
    m2_ovf  = 1'b0;
    if (k_shift_q[MUL_STAGES-1] < 0) begin
      m2_ovf = (m2_prod_q != '0);
    end else if (k_shift_q[MUL_STAGES-1] < QSH_W'(WIDE_W)) begin
      m2_wide = {m2_prod_q, 17'd0} >> k_shift_q[MUL_STAGES-1];
      m2_ovf  = |m2_wide[WIDE_W-1:Z_W];
    end
  end

  assign m3_rounded = ({1'b0, m3_z_q} + (Z_W + 1)'(1)) >> 1;
  assign m3_ratio   = (m3_ovf_q || (m3_rounded > (Z_W + 1)'(RATIO_SAT))) ? RATIO_SAT :
                      RATIO_W'(m3_rounded);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m0_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      k_valid_q  <= '0;
      m3_valid_q <= 1'b0;
      m4_valid_q <= 1'b0;
    end else begin
      m0_valid_q <= rcp_resp_valid_i;
      w1_valid_q <= m0_valid_q;
      k_valid_q  <= {k_valid_q[MUL_STAGES-2:0], w1_valid_q};
      m3_valid_q <= k_valid_q[MUL_STAGES-1];
      m4_valid_q <= m3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m0_sum_q  <= (NUM_NIB * NIB_W)'(rowsum_q[rcp_resp_i.tag[LAYER_W-1:0]]);
    m0_mant_q <= rcp_resp_i.mant;
    m0_exp_q  <= rcp_resp_i.exp;
    m0_err_q  <= rcp_resp_i.err;

    w1_window_q <= WIN_W'(m0_sum_q >> win_offset);
    w1_mant_q   <= m0_mant_q;
    w1_shift_q  <= QSH_W'(4) - QSH_W'(m0_exp_q) - QSH_W'(win_offset);
    w1_err_q    <= m0_err_q;

    for (int unsigned pair = 0; pair < 3; pair++) begin
      k_pair_cs_q[pair] <= k_pair_cs[pair];
      k_pair_q[pair]    <= k_pair_cs_q[pair].sum + k_pair_cs_q[pair].carry;
    end
    k_low_q   <= (WIN_W + 4 * SLICE_W)'(k_pair_q[0]) + ((WIN_W + 4 * SLICE_W)'(k_pair_q[1]) << (2 * SLICE_W));
    k_high_q <= k_pair_q[2];
    m2_prod_q <= PROD_W'(k_low_q) + (PROD_W'(k_high_q) << (4 * SLICE_W));

    k_shift_q[0] <= w1_shift_q;
    k_err_q[0] <= w1_err_q;
    for (int unsigned stage = 1; stage < MUL_STAGES; stage++) begin
      k_shift_q[stage] <= k_shift_q[stage-1];
      k_err_q[stage]   <= k_err_q[stage-1];
    end

    m3_z_q <= m2_wide[Z_W-1:0];
    m3_ovf_q <= m2_ovf || k_err_q[MUL_STAGES-1];

    m4_ratio_q <= m3_ratio;
  end

  // SEND ROWS
  logic [COUNT_W-1:0] send_count_q;
  logic [LAYER_W-1:0] send_row;
  logic               send_fire;
  logic               send_done;
  logic               ratio_done;

  assign send_row = send_count_q[LAYER_W-1:0];
  assign send_done = (send_count_q == COUNT_W'(NUM_LAYER));
  assign ratio_done = (resp_count_q == COUNT_W'(NUM_LAYER)) &&
                      !(m0_valid_q || w1_valid_q || (|k_valid_q) || m3_valid_q || m4_valid_q);
  assign s_valid_o = (state_q == D_RUN) && (path_q == PATH_SERIES) && !send_done;
  assign aux_req_o = (state_q == D_RUN) && (path_q == PATH_EXACT) && !send_done;
  assign send_fire = (s_valid_o && s_ready_i) || (aux_req_o && aux_gnt_i);

  always_comb begin
    s_o       = '0;
    s_o.sb    = sb_q;
    s_o.terms = terms_q;
    s_o.row   = send_row;
    s_o.last  = (send_row == LAYER_W'(NUM_LAYER - 1));
    s_o.data  = row_q[0];
  end

  always_comb begin
    aux_o      = '0;
    aux_o.we   = 1'b1;
    aux_o.car  = sb_q.car;
    aux_o.ctx  = sb_q.ctx;
    aux_o.word = send_row;
    aux_o.data = row_q[0];
  end

  always_ff @(posedge clk_i) begin
    if (a_fire || send_fire) begin
      for (int unsigned row = 0; row + 1 < NUM_LAYER; row++) begin
        row_q[row] <= row_q[row+1];
      end
      row_q[NUM_LAYER-1] <= a_i.data;
    end
  end

  // DECISION OUTPUT
  // The pulse is set from the state's next value rather than decoded from state_q, so the
  // scheduler's input comes straight from a flop in the same cycle as D_DONE.
  logic dec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= (state_q == D_RUN) && send_done && ratio_done;
    end
  end

  assign dec_valid_o = dec_valid_q;

  always_comb begin
    dec_o        = '0;
    dec_o.sb     = sb_q;
    dec_o.path   = path_q;
    dec_o.terms  = terms_q;
    dec_o.ratio  = ratio_q;
    dec_o.tshift = tshift_q;
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= D_RECV;
      sb_q         <= '0;
      tshift_q     <= '0;
      recv_count_q <= '0;
      eval_count_q <= '0;
      any_ge_one_q <= 1'b0;
      any_ge_thr_q <= '0;
      path_q       <= PATH_SERIES;
      terms_q      <= '0;
      req_count_q  <= '0;
      resp_count_q <= '0;
      send_count_q <= '0;
      ratio_q      <= '0;
    end else begin
      if (cmp_valid) begin
        eval_count_q <= eval_count_q + COUNT_W'(1);
        any_ge_one_q <= any_ge_one_q || row_ge_one;
        any_ge_thr_q <= any_ge_thr_q | row_ge_thr;
      end
      if (rcp_valid_o && rcp_ready_i) begin
        req_count_q <= req_count_q + COUNT_W'(1);
      end
      if (rcp_resp_valid_i) begin
        resp_count_q <= resp_count_q + COUNT_W'(1);
      end
      if (send_fire) begin
        send_count_q <= send_count_q + COUNT_W'(1);
      end
      if (m4_valid_q && (m4_ratio_q > ratio_q)) begin
        ratio_q <= m4_ratio_q;
      end

      unique case (state_q)
        D_RECV: begin
          if (a_fire) begin
            sb_q         <= a_i.sb;
            tshift_q     <= a_i.tshift;
            recv_count_q <= recv_count_q + COUNT_W'(1);
            if (a_i.last) begin
              state_q <= D_EVAL;
            end
          end
        end
        D_EVAL: begin
          if (eval_count_q == COUNT_W'(NUM_LAYER)) begin
            path_q       <= path_d;
            terms_q      <= terms_d;
            req_count_q  <= '0;
            resp_count_q <= '0;
            send_count_q <= '0;
            ratio_q      <= '0;
            state_q      <= D_RUN;
          end
        end
        D_RUN: begin
          if (send_done && ratio_done) begin
            state_q <= D_DONE;
          end
        end
        D_DONE: begin
          recv_count_q <= '0;
          eval_count_q <= '0;
          any_ge_one_q <= 1'b0;
          any_ge_thr_q <= '0;
          state_q      <= D_RECV;
        end
        default: state_q <= D_RECV;
      endcase
    end
  end

  // ASSERTIONS
  `BZF_ASSERT_INIT(a_slice_rows, SLICE_W == 3 && SLICES == 6)
  `BZF_ASSERT_HANDSHAKE(a_arow, a_valid_i, a_ready_o, a_i)
  `BZF_ASSERT_HANDSHAKE(a_srow, s_valid_o, s_ready_i, s_o)
  `BZF_ASSERT_HANDSHAKE(a_aux, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT_HANDSHAKE(a_rcp, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT(
      a_rows_in_order,
      a_fire |-> (COUNT_W'(a_i.row) == recv_count_q) && (a_i.last == (a_i.row == LAYER_W'(NUM_LAYER - 1))))
  `BZF_ASSERT(a_same_subband,
              a_fire && (recv_count_q != '0) |-> (a_i.sb == sb_q) && (a_i.tshift == tshift_q))
  `BZF_ASSERT(a_resp_expected,
              rcp_resp_valid_i |-> (state_q == D_RUN) && (resp_count_q < req_count_q))
  `BZF_ASSERT(a_resp_tag, rcp_resp_valid_i |-> (int'(rcp_resp_i.tag) < NUM_LAYER))
  `BZF_ASSERT(a_one_path, !(s_valid_o && aux_req_o))
  `BZF_ASSERT(a_dec_pulse, dec_valid_o |=> !dec_valid_o)
  `BZF_ASSERT(a_dec_in_done, dec_valid_o == (state_q == D_DONE))
  `BZF_ASSERT(a_eval_bound, eval_count_q <= COUNT_W'(NUM_LAYER))
  `BZF_ASSERT_KNOWN(a_valid_known, {a_ready_o, rcp_valid_o, s_valid_o, aux_req_o, dec_valid_o})
  `BZF_COVER(c_series, dec_valid_o && (dec_o.path == PATH_SERIES))
  `BZF_COVER(c_exact, dec_valid_o && (dec_o.path == PATH_EXACT))
  `BZF_COVER(c_rcp_stall, rcp_valid_o && !rcp_ready_i)

endmodule
