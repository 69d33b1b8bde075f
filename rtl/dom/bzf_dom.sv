// Dominance check of A', path and term choice, and the reported ratio r.
module bzf_dom
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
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

  // SIZES
  localparam int unsigned LEVELS = $clog2(NUM_LAYER);
  localparam int unsigned DIST_W = 5;  // t_j - t_min is at most 24
  localparam int unsigned MAG_W = MANT_W + 1;
  localparam int unsigned TERM_W = MAG_W + 24;
  localparam int unsigned ROWSUM_W = TERM_W + LAYER_W;
  localparam int unsigned POS_W = MANT_W - 1;  // a positive A'_ii
  localparam int unsigned SCALED_W = THR_W + POS_W + 24;
  localparam int unsigned CMP_W = ROWSUM_W + 16;
  localparam int unsigned NUM_THR = 3;
  localparam int unsigned LOW_W = 24;  // low part of the row sum tree
  localparam int unsigned TREE_LOW_W = LOW_W + LEVELS;
  localparam int unsigned TREE_HIGH_W = TERM_W - LOW_W + LEVELS;
  localparam int unsigned NIB_W = 4;  // granularity of the ratio window
  localparam int unsigned NUM_NIB = (ROWSUM_W + NIB_W - 1) / NIB_W;
  localparam int unsigned WIN_W = 20;  // row sum window, at least 17 significant bits
  localparam int unsigned OFS_W = $clog2(NUM_NIB * NIB_W);
  localparam int unsigned SLICE_W = 3;  // multiplier slices
  localparam int unsigned SLICES = 6;
  localparam int unsigned PAIR_W = WIN_W + 2 * SLICE_W;
  localparam int unsigned MUL_STAGES = 4;
  localparam int unsigned CMP_STAGE = (LEVELS + 1 > MUL_STAGES + 1) ? LEVELS + 1 : MUL_STAGES + 1;
  localparam int unsigned ROWSUM_DELAY = CMP_STAGE - LEVELS - 1;
  localparam int unsigned PROD_W = WIN_W + RECIP_W;
  localparam int unsigned WIDE_W = PROD_W + 17;
  localparam int unsigned Z_W = 18;
  localparam int unsigned QSH_W = RECIP_EXP_W + 1;
  localparam int unsigned COUNT_W = LAYER_W + 1;
  localparam logic [RATIO_W-1:0] RATIO_SAT = '1;

  typedef struct packed {
    logic [LAYER_W-1:0]               row;
    logic                             nonpos;     // A'_ii <= 0
    logic signed [MANT_W-1:0]         diag_mant;
    logic [DIST_W-1:0]                spread;
    logic [SCALED_W-1:0]              diag;
    logic [NUM_THR-1:0][SCALED_W-1:0] thr_diag;
  } side_t;

  typedef enum logic [2:0] {
    D_RECV,
    D_EVAL,
    D_RUN,
    D_DONE
  } dom_state_e;

  typedef struct packed {
    logic [PAIR_W-1:0] carry;
    logic [PAIR_W-1:0] sum;
  } pair_cs_t;

  function automatic logic [MAG_W-1:0] abs_sum(cplx18_t entry);
    logic [MANT_W-1:0] re_mag;
    logic [MANT_W-1:0] im_mag;
    re_mag = entry.re[MANT_W-1] ? MANT_W'(-entry.re) : MANT_W'(entry.re);
    im_mag = entry.im[MANT_W-1] ? MANT_W'(-entry.im) : MANT_W'(entry.im);
    return MAG_W'(re_mag) + MAG_W'(im_mag);
  endfunction

  // Full adder row, carry shifted into place
  function automatic pair_cs_t compress(logic [PAIR_W-1:0] a, logic [PAIR_W-1:0] b,
                                        logic [PAIR_W-1:0] c);
    pair_cs_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Smallest shift of a row, as a tree
  function automatic tshift_t min_shift(tvec_t shifts);
    tshift_t lowest[NUM_LAYER];
    for (int unsigned col = 0; col < NUM_LAYER; col++) begin
      lowest[col] = shifts[col];
    end
    for (int unsigned span = 1; span < NUM_LAYER; span = span * 2) begin
      for (int unsigned col = 0; col + span < NUM_LAYER; col = col + 2 * span) begin
        if (lowest[col+span] < lowest[col]) begin
          lowest[col] = lowest[col+span];
        end
      end
    end
    return lowest[0];
  endfunction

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

  // INPUT STAGES
  // Rows are registered before the smallest shift is formed, and that minimum is registered
  // before the distances, because the minimum over the row's shifts does not fit behind
  // the port or ahead of the subtract. The shifts are the same for every row of a subband.
  logic                      in_valid_q;
  logic        [LAYER_W-1:0] in_row_q;
  krow_t                     in_data_q;
  tvec_t                     in_tshift_q;
  logic                      min_valid_q;
  logic        [LAYER_W-1:0] min_row_q;
  krow_t                     min_data_q;
  tvec_t                     min_tshift_q;
  tshift_t                   t_min_q;
  logic                      p0_valid_q;
  logic        [LAYER_W-1:0] p0_row_q;
  logic signed [ MANT_W-1:0] p0_diag_q;
  logic        [  MAG_W-1:0] p0_mag_q     [NUM_LAYER];
  logic        [ DIST_W-1:0] p0_dist_q    [NUM_LAYER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      min_valid_q <= 1'b0;
      p0_valid_q  <= 1'b0;
    end else begin
      in_valid_q  <= a_fire;
      min_valid_q <= in_valid_q;
      p0_valid_q  <= min_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire) begin
      in_row_q    <= a_i.row;
      in_data_q   <= a_i.data;
      in_tshift_q <= a_i.tshift;
    end
    if (in_valid_q) begin
      min_row_q    <= in_row_q;
      min_data_q   <= in_data_q;
      min_tshift_q <= in_tshift_q;
      t_min_q      <= min_shift(in_tshift_q);
    end
    if (min_valid_q) begin
      p0_row_q  <= min_row_q;
      p0_diag_q <= min_data_q[min_row_q].re;
      for (int unsigned col = 0; col < NUM_LAYER; col++) begin
        p0_mag_q[col]  <= abs_sum(min_data_q[col]);
        p0_dist_q[col] <= DIST_W'(min_tshift_q[col] - t_min_q);
      end
    end
  end

  // ROW SUM TREE
  // Level 0 holds the shifted magnitudes, with the diagonal term zeroed. The sums are kept
  // in a low part of LOW_W bits and a high part, each with its own carries, and joined in
  // a last stage, so no add spans the whole row sum.
  logic  [    CMP_STAGE:0] tree_valid_q;
  logic  [ TREE_LOW_W-1:0] tree_low_q      [   LEVELS+1] [NUM_LAYER];
  logic  [TREE_HIGH_W-1:0] tree_high_q     [   LEVELS+1] [NUM_LAYER];
  logic  [   ROWSUM_W-1:0] rowsum_joined_q;
  side_t                   side_q          [CMP_STAGE+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[CMP_STAGE-1:0], p0_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < NUM_LAYER; col++) begin
      automatic logic [TERM_W-1:0] term = TERM_W'(p0_mag_q[col]) << p0_dist_q[col];
      if (LAYER_W'(col) == p0_row_q) begin
        tree_low_q[0][col]  <= '0;
        tree_high_q[0][col] <= '0;
      end else begin
        tree_low_q[0][col]  <= TREE_LOW_W'(term[LOW_W-1:0]);
        tree_high_q[0][col] <= TREE_HIGH_W'(term >> LOW_W);
      end
    end
    side_q[0] <= '0;
    side_q[0].row <= p0_row_q;
    side_q[0].diag_mant <= p0_diag_q;
    side_q[0].nonpos <= (p0_diag_q <= 0);
    side_q[0].spread <= p0_dist_q[p0_row_q];

    rowsum_joined_q <= {
      (ROWSUM_W - LOW_W)'(tree_high_q[LEVELS][0]) + (ROWSUM_W - LOW_W)'(tree_low_q[LEVELS][0] >> LOW_W),
      tree_low_q[LEVELS][0][LOW_W-1:0]
    };
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    always_ff @(posedge clk_i) begin
      for (int unsigned idx = 0; idx < (NUM_LAYER >> level); idx++) begin
        tree_low_q[level][idx]  <= tree_low_q[level-1][2*idx] + tree_low_q[level-1][2*idx+1];
        tree_high_q[level][idx] <= tree_high_q[level-1][2*idx] + tree_high_q[level-1][2*idx+1];
      end
      for (int unsigned idx = (NUM_LAYER >> level); idx < NUM_LAYER; idx++) begin
        tree_low_q[level][idx]  <= '0;
        tree_high_q[level][idx] <= '0;
      end
    end
  end

  // Threshold products from 3-bit slices of A'_ii, summed over three stages, then the
  // shift by t_i - t_min, then a delay to meet the row sum.
  logic [THR_W+SLICE_W-1:0] thr_part_q[NUM_THR][SLICES];
  logic [POS_W-1:0] diag_copy[NUM_THR];

  // Every threshold reads its own copy of A'_ii, kept apart in synthesis, because one
  // register would drive the slices of all three products.
  for (genvar idx = 0; idx < NUM_THR; idx++) begin : g_diag_copy
    (* keep *) logic [POS_W-1:0] diag_copy_q;

    always_ff @(posedge clk_i) begin
      diag_copy_q <= p0_diag_q[POS_W-1:0];
    end

    assign diag_copy[idx] = diag_copy_q;
  end
  logic [THR_W+2*SLICE_W-1:0] thr_pair_q[NUM_THR] [3];
  logic [THR_W+4*SLICE_W-1:0] thr_low_q [NUM_THR];
  logic [THR_W+2*SLICE_W-1:0] thr_high_q[NUM_THR];

  for (genvar level = 1; level <= CMP_STAGE; level++) begin : g_side
    if (level == 1) begin : g_slices
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          for (int unsigned slice = 0; slice < SLICES; slice++) begin
            thr_part_q[idx][slice] <= (THR_W + SLICE_W)'(thr_q[idx]) * (THR_W + SLICE_W)'(
                SLICE_W'((SLICE_W * SLICES)'(diag_copy[idx]) >> (slice * SLICE_W)));
          end
        end
      end
    end else if (level == 2) begin : g_pairs
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          for (int unsigned pair = 0; pair < 3; pair++) begin
            thr_pair_q[idx][pair] <= (THR_W + 2 * SLICE_W)'(thr_part_q[idx][2*pair]) +
                                     ((THR_W + 2 * SLICE_W)'(thr_part_q[idx][2*pair+1]) << SLICE_W);
          end
        end
      end
    end else if (level == 3) begin : g_low
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          thr_low_q[idx]  <= (THR_W + 4 * SLICE_W)'(thr_pair_q[idx][0]) +
                             ((THR_W + 4 * SLICE_W)'(thr_pair_q[idx][1]) << (2 * SLICE_W));
          thr_high_q[idx] <= thr_pair_q[idx][2];
        end
      end
    end else if (level == 4) begin : g_sum
      always_ff @(posedge clk_i) begin
        side_q[level]      <= side_q[level-1];
        side_q[level].diag <= SCALED_W'(side_q[level-1].diag_mant[POS_W-1:0]);
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          side_q[level].thr_diag[idx] <= SCALED_W'(thr_low_q[idx]) +
                                         (SCALED_W'(thr_high_q[idx]) << (4 * SLICE_W));
        end
      end
    end else if (level == 5) begin : g_shift
      always_ff @(posedge clk_i) begin
        side_q[level]      <= side_q[level-1];
        side_q[level].diag <= side_q[level-1].diag << side_q[level-1].spread;
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          side_q[level].thr_diag[idx] <= side_q[level-1].thr_diag[idx] << side_q[level-1].spread;
        end
      end
    end else begin : g_delay
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
      end
    end
  end

  // The row sum waits for the side values where the tree is shorter.
  logic [ROWSUM_W-1:0] rowsum_at_cmp;

  if (ROWSUM_DELAY == 0) begin : g_no_delay
    assign rowsum_at_cmp = rowsum_joined_q;
  end else begin : g_delay
    logic [ROWSUM_W-1:0] rowsum_delay_q[ROWSUM_DELAY];

    always_ff @(posedge clk_i) begin
      rowsum_delay_q[0] <= rowsum_joined_q;
      for (int unsigned stage = 1; stage < ROWSUM_DELAY; stage++) begin
        rowsum_delay_q[stage] <= rowsum_delay_q[stage-1];
      end
    end

    assign rowsum_at_cmp = rowsum_delay_q[ROWSUM_DELAY-1];
  end

  // ROW COMPARE
  logic                       cmp_valid;
  side_t                      cmp_side;
  logic        [ROWSUM_W-1:0] cmp_rowsum;
  logic                       row_ge_one;
  logic        [ NUM_THR-1:0] row_ge_thr;
  logic                       any_ge_one_q;
  logic        [ NUM_THR-1:0] any_ge_thr_q;
  logic        [ COUNT_W-1:0] eval_count_q;
  logic        [ROWSUM_W-1:0] rowsum_q     [NUM_LAYER];
  logic signed [  MANT_W-1:0] diag_mant_q  [NUM_LAYER];
  logic        [  DIST_W-1:0] dist_q       [NUM_LAYER];

  assign cmp_valid  = tree_valid_q[CMP_STAGE];
  assign cmp_side   = side_q[CMP_STAGE];
  assign cmp_rowsum = rowsum_at_cmp;
  assign row_ge_one = cmp_side.nonpos || (CMP_W'(cmp_rowsum) >= CMP_W'(cmp_side.diag));

  always_comb begin
    for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
      row_ge_thr[idx] = cmp_side.nonpos || ({cmp_rowsum, 16'd0} >= CMP_W'(cmp_side.thr_diag[idx]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_valid) begin
      rowsum_q[cmp_side.row]    <= cmp_rowsum;
      diag_mant_q[cmp_side.row] <= cmp_side.diag_mant;
      dist_q[cmp_side.row]      <= cmp_side.spread;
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
  assign dec_valid_o = (state_q == D_DONE);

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
  `BZF_ASSERT_INIT(a_levels, LEVELS >= 2 && (1 << LEVELS) == NUM_LAYER)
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
  `BZF_ASSERT(a_eval_bound, eval_count_q <= COUNT_W'(NUM_LAYER))
  `BZF_ASSERT_KNOWN(a_valid_known, {a_ready_o, rcp_valid_o, s_valid_o, aux_req_o, dec_valid_o})
  `BZF_COVER(c_series, dec_valid_o && (dec_o.path == PATH_SERIES))
  `BZF_COVER(c_exact, dec_valid_o && (dec_o.path == PATH_EXACT))
  `BZF_COVER(c_rcp_stall, rcp_valid_o && !rcp_ready_i)

endmodule
