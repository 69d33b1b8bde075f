// Gram pass of one subband on the array and equilibration of A into A'.
module bzf_gram
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input job_table_t jobs_i,

  // admission
  input  logic g_valid_i,
  output logic g_ready_o,
  input  sb_t  g_sb_i,
  input  exp_t g_exp_i,

  // array
  output logic          pass_req_o,
  output age_t          pass_age_o,
  input  logic          pass_gnt_i,
  output logic          pass_done_o,
  output logic          issue_valid_o,
  input  logic          issue_ready_i,
  output arr_issue_t    issue_o,
  input  logic          tree_valid_i,
  input  arr_tree_res_t tree_i,

  // H rows
  output logic       hrd_req_o,
  output hrow_addr_t hrd_addr_o,
  input  logic       hrd_gnt_i,
  input  logic       hrd_rvalid_i,
  input  hrow_t      hrd_rdata_i,

  // A' rows
  output logic   a_valid_o,
  input  logic   a_ready_i,
  output a_row_t a_o
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned NUM_PAIR = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIR);
  localparam int unsigned NORM_PAR = 4;  // entries normalized per cycle
  localparam int unsigned NORM_STEPS = (NUM_PAIR + NORM_PAR - 1) / NORM_PAR;
  localparam int unsigned RAW_SLOTS = NORM_STEPS * NORM_PAR;
  localparam int unsigned NORM_LAT = 5;  // register stages ahead of the write into norm_q
  localparam int unsigned STEP_W = $clog2(NORM_STEPS + NORM_LAT + 1);
  localparam int unsigned SIG_W = 47;
  localparam int unsigned RAW_W = SIG_W + 2;  // sig plus the Gram diagonal, signed
  localparam int unsigned WIDE_W = RAW_W + 17;
  localparam int unsigned Z_W = 19;
  localparam int unsigned SH_W = 6;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned ROW_FIFO_DEPTH = 3;
  localparam int unsigned FIFO_CNT_W = $clog2(ROW_FIFO_DEPTH + 1);
  localparam int unsigned MANT_MAX = (1 << (MANT_W - 1)) - 1;

  typedef logic [RAW_SLOTS-1:0][LAYER_W-1:0] coord_tab_t;
  typedef logic [RAW_SLOTS-1:0] flag_tab_t;

  typedef struct packed {
    logic signed [RAW_W-1:0] im;
    logic signed [RAW_W-1:0] re;
  } raw_t;

  typedef enum logic [2:0] {
    G_IDLE,
    G_PASS,
    G_COLLECT,
    G_SCALE,
    G_NORM,
    G_SEND
  } gram_state_e;

  // PAIR TABLES
  // Pairs (i, j >= i) are numbered row by row, which is also the issue order and the tag.
  function automatic int unsigned pair_index(int unsigned row, int unsigned col);
    return row * NUM_LAYER - (row * (row - 1)) / 2 + (col - row);
  endfunction

  function automatic coord_tab_t make_coord(logic want_col);
    coord_tab_t tab;
    tab = '0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      for (int unsigned col = row; col < NUM_LAYER; col++) begin
        tab[pair_index(row, col)] = want_col ? LAYER_W'(col) : LAYER_W'(row);
      end
    end
    return tab;
  endfunction

  function automatic flag_tab_t make_diag();
    flag_tab_t tab;
    tab = '0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      tab[pair_index(row, row)] = 1'b1;
    end
    return tab;
  endfunction

  localparam coord_tab_t PAIR_ROW = make_coord(1'b0);
  localparam coord_tab_t PAIR_COL = make_coord(1'b1);
  localparam flag_tab_t PAIR_DIAG = make_diag();

  function automatic cplx18_t widen(cplx16_t entry);
    cplx18_t out;
    out.re = MANT_W'(entry.re);
    out.im = MANT_W'(entry.im);
    return out;
  endfunction

  function automatic cplx18_t conj18(cplx18_t entry);
    cplx18_t out;
    out.re = entry.re;
    out.im = -entry.im;
    return out;
  endfunction

  // Bit length of a non-negative diagonal entry.
  function automatic logic [SH_W-1:0] bit_length(logic [RAW_W-2:0] value);
    logic [SH_W-1:0] len;
    len = '0;
    for (int unsigned bit_idx = 0; bit_idx < RAW_W - 1; bit_idx++) begin
      if (value[bit_idx]) begin
        len = SH_W'(bit_idx + 1);
      end
    end
    return len;
  endfunction

  // Magnitude rounded half away from zero and saturated to 18 bits. The sign is put
  // back in the next stage.
  function automatic logic [MANT_W-1:0] round_mag(logic [Z_W-1:0] z, logic ovf);
    logic [Z_W:0] rounded;
    rounded = ({1'b0, z} + (Z_W + 1)'(1)) >> 1;
    if (ovf || (rounded > (Z_W + 1)'(MANT_MAX))) begin
      return MANT_W'(MANT_MAX);
    end
    return MANT_W'(rounded);
  endfunction

  gram_state_e             state_q;
  sb_t                     sb_q;
  exp_t                    exp_q;

  // SIGMA^2 ALIGNMENT
  logic        [      3:0] sig_stage_q;  // one-hot progress after admission
  logic signed [     10:0] sig_shift_q;
  logic        [     15:0] sig_mant_q;
  logic                    sig_zero_q;
  logic                    sig_sat_q;
  logic                    sig_left_q;
  logic        [      5:0] sig_left_amt_q;
  logic        [      4:0] sig_right_amt_q;
  logic        [SIG_W-1:0] sig_left_val_q;
  logic                    sig_left_ovf_q;
  logic        [     16:0] sig_biased_q;
  logic        [SIG_W-1:0] sig_q;
  logic        [SIG_W-1:0] sig_d;
  logic                    sig_ready_q;
  logic                    accept;
  logic        [     15:0] job_sig_mant;
  exp_t                    job_sig_exp;

  assign accept = g_valid_i && g_ready_o;
  assign job_sig_mant = jobs_i[sb_q.car][sb_q.jslot].sigma2_mant;
  assign job_sig_exp = jobs_i[sb_q.car][sb_q.jslot].sigma2_exp;

  // The shift is classified, then both shifts are formed, then one is selected, a stage
  // each, to keep the compares and the rounding add off the shifter paths.
  always_comb begin
    if (sig_zero_q) begin
      sig_d = '0;
    end else if (sig_sat_q || (sig_left_q && sig_left_ovf_q)) begin
      sig_d = {SIG_W{1'b1}};
    end else if (sig_left_q) begin
      sig_d = sig_left_val_q;
    end else begin
      sig_d = SIG_W'(sig_biased_q >> sig_right_amt_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_stage_q     <= '0;
      sig_shift_q     <= '0;
      sig_mant_q      <= '0;
      sig_zero_q      <= 1'b0;
      sig_sat_q       <= 1'b0;
      sig_left_q      <= 1'b0;
      sig_left_amt_q  <= '0;
      sig_right_amt_q <= '0;
      sig_left_val_q  <= '0;
      sig_left_ovf_q  <= 1'b0;
      sig_biased_q    <= '0;
      sig_q           <= '0;
      sig_ready_q     <= 1'b0;
    end else begin
      sig_stage_q <= {sig_stage_q[2:0], accept};
      if (accept) begin
        sig_ready_q <= 1'b0;
      end
      if (sig_stage_q[0]) begin
        sig_mant_q  <= job_sig_mant;
        sig_shift_q <= 11'(job_sig_exp) + 11'sd30 - (11'(exp_q) <<< 1);
      end
      if (sig_stage_q[1]) begin
        sig_zero_q      <= (sig_mant_q == '0) || (sig_shift_q < -11'sd17);
        sig_sat_q       <= sig_shift_q >= 11'sd47;
        sig_left_q      <= sig_shift_q >= 11'sd0;
        sig_left_amt_q  <= sig_shift_q[5:0];
        sig_right_amt_q <= 5'(-sig_shift_q);
      end
      if (sig_stage_q[2]) begin
        automatic logic [62:0] shifted = 63'(sig_mant_q) << sig_left_amt_q;
        sig_left_val_q <= SIG_W'(shifted);
        sig_left_ovf_q <= |shifted[62:SIG_W];
        sig_biased_q   <= 17'(sig_mant_q) + (17'(1) << (sig_right_amt_q - 5'd1));
      end
      if (sig_stage_q[3]) begin
        sig_q       <= sig_d;
        sig_ready_q <= 1'b1;
      end
    end
  end

  // H ROW READS
  logic                   rd_active_q;
  logic  [   LAYER_W-1:0] rd_stat_q;
  logic  [   LAYER_W-1:0] rd_row_q;
  logic                   rd_inflight_q;
  logic                   rd_fire;
  logic                   fifo_in_ready;
  logic                   fifo_valid;
  logic                   fifo_pop;
  hrow_t                  fifo_row;
  logic  [FIFO_CNT_W-1:0] fifo_count;

  // Reads are issued against credits so that every row in flight has a FIFO place.
  assign hrd_req_o  = rd_active_q &&
                      ((FIFO_CNT_W + 1)'(fifo_count) + (FIFO_CNT_W + 1)'(rd_inflight_q) <
                       (FIFO_CNT_W + 1)'(ROW_FIFO_DEPTH));
  assign hrd_addr_o = '{car: sb_q.car, ctx: sb_q.ctx, row: rd_row_q};
  assign rd_fire = hrd_req_o && hrd_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q   <= 1'b0;
      rd_stat_q     <= '0;
      rd_row_q      <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      rd_inflight_q <= rd_fire;
      if (accept) begin
        rd_active_q <= 1'b1;
        rd_stat_q   <= '0;
        rd_row_q    <= '0;
      end else if (rd_fire) begin
        if (rd_row_q == LAYER_W'(NUM_LAYER - 1)) begin
          if (rd_stat_q == LAYER_W'(NUM_LAYER - 1)) begin
            rd_active_q <= 1'b0;
          end
          rd_stat_q <= rd_stat_q + LAYER_W'(1);
          rd_row_q  <= rd_stat_q + LAYER_W'(1);
        end else begin
          rd_row_q <= rd_row_q + LAYER_W'(1);
        end
      end
    end
  end

  bzf_fifo #(
      .WIDTH($bits(hrow_t)),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (hrd_rvalid_i),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (hrd_rdata_i),
    .out_valid_o(fifo_valid),
    .out_ready_i(fifo_pop),
    .out_data_o (fifo_row),
    .count_o    (fifo_count)
  );

  // ISSUE
  logic       [LAYER_W-1:0] is_stat_q;
  logic       [LAYER_W-1:0] is_row_q;
  logic       [  SEG_W-1:0] is_seg_q;
  logic       [ PAIR_W-1:0] is_pair_q;
  logic                     pass_own_q;
  hrow_t                    stat_row_q;
  logic                     issue_fire;
  logic                     stage_ready;
  logic                     load;
  logic                     seg_last;
  logic                     on_diag;
  logic                     pass_last;
  arr_issue_t               issue_d;
  arr_issue_t               issue_q;
  logic                     issue_valid_q;
  logic                     issue_done_q;  // final operand set of the pass

  // Operand sets go through one register ahead of the port, which loads whenever it is
  // empty or being taken, so the issue rate stays one a cycle.
  assign seg_last      = (is_seg_q == SEG_W'(SEGS - 1));
  assign on_diag       = (is_row_q == is_stat_q);
  assign pass_last     = seg_last && (is_pair_q == PAIR_W'(NUM_PAIR - 1));
  assign pass_req_o    = (state_q == G_PASS) && !pass_own_q;
  assign pass_age_o    = sb_q.age;
  assign stage_ready   = !issue_valid_q || issue_ready_i;
  assign load          = (state_q == G_PASS) && pass_gnt_i && fifo_valid && stage_ready;
  assign fifo_pop      = load && seg_last;
  assign issue_valid_o = issue_valid_q;
  assign issue_o       = issue_q;
  assign issue_fire    = issue_valid_q && issue_ready_i;
  assign pass_done_o   = issue_fire && issue_done_q;

  // The stationary row comes straight from the FIFO while row i itself streams.
  always_comb begin
    issue_d       = '0;
    issue_d.mode  = ARR_TREE;
    issue_d.first = (is_seg_q == '0);
    issue_d.last  = seg_last;
    issue_d.shift = '0;
    issue_d.tag   = tag_t'(is_pair_q);
    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      issue_d.a[lane] = widen(on_diag ? fifo_row[int'(is_seg_q)*NUM_LANE+lane] :
                              stat_row_q[int'(is_seg_q)*NUM_LANE+lane]);
      issue_d.b[lane] = conj18(widen(fifo_row[int'(is_seg_q)*NUM_LANE+lane]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= 1'b0;
    end else if (load) begin
      issue_valid_q <= 1'b1;
      issue_done_q  <= pass_last;
    end else if (issue_ready_i) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      issue_q <= issue_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_stat_q  <= '0;
      is_row_q   <= '0;
      is_seg_q   <= '0;
      is_pair_q  <= '0;
      pass_own_q <= 1'b0;
    end else begin
      if (accept) begin
        is_stat_q  <= '0;
        is_row_q   <= '0;
        is_seg_q   <= '0;
        is_pair_q  <= '0;
        pass_own_q <= 1'b0;
      end else begin
        if (pass_req_o && pass_gnt_i) begin
          pass_own_q <= 1'b1;
        end
        if (load) begin
          is_seg_q <= seg_last ? '0 : is_seg_q + SEG_W'(1);
        end
        if (fifo_pop) begin
          is_pair_q <= is_pair_q + PAIR_W'(1);
          if (is_row_q == LAYER_W'(NUM_LAYER - 1)) begin
            is_stat_q <= is_stat_q + LAYER_W'(1);
            is_row_q  <= is_stat_q + LAYER_W'(1);
          end else begin
            is_row_q <= is_row_q + LAYER_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop && on_diag) begin
      stat_row_q <= fifo_row;
    end
  end

  // RESULT COLLECTION
  logic [NUM_PAIR-1:0] seen_q;
  logic [    PAIR_W:0] result_count_q;
  raw_t                raw_q          [RAW_SLOTS];
  logic [  PAIR_W-1:0] tree_pair;
  logic                tree_valid_q;
  logic [  PAIR_W-1:0] tree_pair_q;
  logic                tree_diag_q;
  raw_t                tree_sum_q;
  logic                raw_valid_q;
  logic [  PAIR_W-1:0] raw_pair_q;
  raw_t                raw_new_q;

  assign tree_pair = tree_i.tag[PAIR_W-1:0];

  // Results are registered, get sigma^2 on the diagonal in the next stage, and are
  // written into raw_q and counted in the one after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= 1'b0;
      raw_valid_q  <= 1'b0;
    end else begin
      tree_valid_q <= tree_valid_i;
      raw_valid_q  <= tree_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_valid_i) begin
      tree_pair_q   <= tree_pair;
      tree_diag_q   <= PAIR_DIAG[tree_pair];
      tree_sum_q.re <= tree_i.total.re[RAW_W-1:0];
      tree_sum_q.im <= tree_i.total.im[RAW_W-1:0];
    end
    if (tree_valid_q) begin
      raw_pair_q   <= tree_pair_q;
      raw_new_q.im <= tree_sum_q.im;
      raw_new_q.re <= tree_diag_q ? tree_sum_q.re + RAW_W'(sig_q) : tree_sum_q.re;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q         <= '0;
      result_count_q <= '0;
    end else if (accept) begin
      seen_q         <= '0;
      result_count_q <= '0;
    end else if (raw_valid_q) begin
      seen_q[raw_pair_q] <= 1'b1;
      result_count_q     <= result_count_q + (PAIR_W + 1)'(1);
    end
  end

  // EQUILIBRATION SHIFTS
  localparam int unsigned MAX_GROUPS = NUM_LAYER / 4;

  logic    [1:0] scale_step_q;
  tshift_t       u_q                             [ NUM_LAYER];
  tshift_t       t_q                             [ NUM_LAYER];
  tshift_t       u_group_q                       [MAX_GROUPS];
  tshift_t       u_max_q;  // largest u_i less 15

  function automatic tshift_t max_of_four(tshift_t first, tshift_t second, tshift_t third,
                                          tshift_t fourth);
    tshift_t left;
    tshift_t right;
    left  = (second > first) ? second : first;
    right = (fourth > third) ? fourth : third;
    return (right > left) ? right : left;
  endfunction

  logic diag_negative;

  always_comb begin
    diag_negative = 1'b0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      diag_negative |= raw_q[pair_index(row, row)].re[RAW_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == G_SCALE) begin
      if (scale_step_q == 2'd0) begin
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          automatic logic [SH_W-1:0] len = bit_length(raw_q[pair_index(row, row)].re[RAW_W-2:0]);
          u_q[row] <= $signed(TSHIFT_W'(len) - TSHIFT_W'(16)) >>> 1;
        end
      end else if (scale_step_q == 2'd1) begin
        for (int unsigned group = 0; group < MAX_GROUPS; group++) begin
          u_group_q[group] <=
              max_of_four(u_q[4*group], u_q[4*group+1], u_q[4*group+2], u_q[4*group+3]);
        end
      end else if (scale_step_q == 2'd2) begin
        u_max_q <= max_of_four(u_group_q[0], u_group_q[1%MAX_GROUPS], u_group_q[2%MAX_GROUPS],
                               u_group_q[3%MAX_GROUPS]) - TSHIFT_W'(15);
      end else begin
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          t_q[row] <= (u_q[row] > u_max_q) ? u_q[row] : u_max_q;
        end
      end
    end
  end

  // NORMALIZATION PIPELINE
  localparam int unsigned MAG_LO_W = RAW_W / 2;  // low part of the split negation

  logic [STEP_W-1:0] norm_step_q;
  logic n0_valid_q[NORM_PAR];
  logic [LAYER_W-1:0] n0_row_q[NORM_PAR];
  logic [LAYER_W-1:0] n0_col_q[NORM_PAR];
  logic n0_neg_q[NORM_PAR][2];
  logic [MAG_LO_W:0] n0_lo_q[NORM_PAR][2];  // low part plus its carry
  logic [RAW_W-MAG_LO_W-1:0] n0_hi_q[NORM_PAR][2];
  logic n1_valid_q[NORM_PAR];
  logic [LAYER_W-1:0] n1_row_q[NORM_PAR];
  logic [LAYER_W-1:0] n1_col_q[NORM_PAR];
  logic [SH_W-1:0] n1_sh_q[NORM_PAR];
  logic [RAW_W-1:0] n1_mag_q[NORM_PAR][2];
  logic n1_neg_q[NORM_PAR][2];
  logic n2_valid_q[NORM_PAR];
  logic [LAYER_W-1:0] n2_row_q[NORM_PAR];
  logic [LAYER_W-1:0] n2_col_q[NORM_PAR];
  logic [Z_W-1:0] n2_z_q[NORM_PAR][2];
  logic n2_ovf_q[NORM_PAR][2];
  logic n2_neg_q[NORM_PAR][2];
  logic n3_valid_q[NORM_PAR];
  logic n3_diag_q[NORM_PAR];
  logic [NUM_LAYER-1:0] n3_row_hot_q[NORM_PAR];
  logic [NUM_LAYER-1:0] n3_col_hot_q[NORM_PAR];
  logic [MANT_W-1:0] n3_mag_q[NORM_PAR][2];
  logic n3_neg_q[NORM_PAR][2];
  logic [NUM_LAYER-1:0] n4_row_hot_q[NORM_PAR];  // zero when the slot is empty
  logic [NUM_LAYER-1:0] n4_col_hot_q[NORM_PAR];
  logic [NUM_LAYER-1:0] n4_mirror_hot_q[NORM_PAR];  // row of the mirror, zero on the diagonal
  cplx18_t n4_value_q[NORM_PAR];
  cplx18_t n4_mirror_q[NORM_PAR];
  krow_t norm_q[NUM_LAYER];
  logic feeding_q;  // raw_q head goes into the pipeline

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        n0_valid_q[slot] <= 1'b0;
        n1_valid_q[slot] <= 1'b0;
        n2_valid_q[slot] <= 1'b0;
        n3_valid_q[slot] <= 1'b0;
      end
    end else begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        n0_valid_q[slot] <= feeding_q && ((int'(norm_step_q) * NORM_PAR + slot) < NUM_PAIR);
        n1_valid_q[slot] <= n0_valid_q[slot];
        n2_valid_q[slot] <= n1_valid_q[slot];
        n3_valid_q[slot] <= n2_valid_q[slot];
      end
    end
  end

  // Stage 0 takes the raw entries at the head of raw_q, which shifts by NORM_PAR each step,
  // and starts the negation on the low half.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic int unsigned pair = feeding_q ? int'(norm_step_q) * NORM_PAR + slot : slot;
      n0_row_q[slot] <= PAIR_ROW[pair];
      n0_col_q[slot] <= PAIR_COL[pair];
      for (int unsigned part = 0; part < 2; part++) begin
        automatic logic [RAW_W-1:0] raw = (part == 0) ? raw_q[slot].re : raw_q[slot].im;
        automatic logic neg = raw[RAW_W-1];
        automatic logic [RAW_W-1:0] ones = neg ? ~raw : raw;
        n0_neg_q[slot][part] <= neg;
        n0_lo_q[slot][part]  <= (MAG_LO_W + 1)'(ones[MAG_LO_W-1:0]) + (MAG_LO_W + 1)'(neg);
        n0_hi_q[slot][part]  <= ones[RAW_W-1:MAG_LO_W];
      end
    end
  end

  // Stage 1 finishes the magnitudes and forms the shift from t_row + t_col.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic
      logic signed [TSHIFT_W:0]
      total = (TSHIFT_W + 1)'(t_q[n0_row_q[slot]]) + (TSHIFT_W + 1)'(t_q[n0_col_q[slot]]);
      n1_row_q[slot] <= n0_row_q[slot];
      n1_col_q[slot] <= n0_col_q[slot];
      n1_sh_q[slot]  <= SH_W'(total + (TSHIFT_W + 1)'(16));
      for (int unsigned part = 0; part < 2; part++) begin
        n1_neg_q[slot][part] <= n0_neg_q[slot][part];
        n1_mag_q[slot][part] <= {
          n0_hi_q[slot][part] + (RAW_W - MAG_LO_W)'(n0_lo_q[slot][part][MAG_LO_W]),
          n0_lo_q[slot][part][MAG_LO_W-1:0]
        };
      end
    end
  end

  // Stage 2 forms floor(|x| * 2^(1 - s)) as {|x|, 17 zeros} >> (s + 16), flagging overflow.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      n2_row_q[slot] <= n1_row_q[slot];
      n2_col_q[slot] <= n1_col_q[slot];
      for (int unsigned part = 0; part < 2; part++) begin
        automatic logic [WIDE_W-1:0] wide = {n1_mag_q[slot][part], 17'd0} >> n1_sh_q[slot];
        n2_z_q[slot][part]   <= wide[Z_W-1:0];
        n2_ovf_q[slot][part] <= |wide[WIDE_W-1:Z_W];
        n2_neg_q[slot][part] <= n1_neg_q[slot][part];
      end
    end
  end

  // Stage 3 rounds the magnitudes and decodes the places of the entry and its mirror.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      n3_diag_q[slot]    <= (n2_row_q[slot] == n2_col_q[slot]);
      n3_row_hot_q[slot] <= NUM_LAYER'(1) << n2_row_q[slot];
      n3_col_hot_q[slot] <= NUM_LAYER'(1) << n2_col_q[slot];
      for (int unsigned part = 0; part < 2; part++) begin
        n3_mag_q[slot][part] <= round_mag(n2_z_q[slot][part], n2_ovf_q[slot][part]);
        n3_neg_q[slot][part] <= n2_neg_q[slot][part];
      end
    end
  end

  // Stage 4 puts the signs back. The mirror is the conjugate, so its imaginary part takes
  // the magnitude with the opposite sign.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic logic signed [MANT_W-1:0] re_pos = $signed(n3_mag_q[slot][0]);
      automatic logic signed [MANT_W-1:0] im_pos = $signed(n3_mag_q[slot][1]);
      n4_row_hot_q[slot]    <= n3_valid_q[slot] ? n3_row_hot_q[slot] : '0;
      n4_col_hot_q[slot]    <= n3_col_hot_q[slot];
      n4_mirror_hot_q[slot] <= (n3_valid_q[slot] && !n3_diag_q[slot]) ? n3_row_hot_q[slot] : '0;
      n4_value_q[slot].re  <= n3_neg_q[slot][0] ? -re_pos : re_pos;
      n4_value_q[slot].im  <= n3_neg_q[slot][1] ? -im_pos : im_pos;
      n4_mirror_q[slot].re <= n3_neg_q[slot][0] ? -re_pos : re_pos;
      n4_mirror_q[slot].im <= n3_neg_q[slot][1] ? im_pos : -im_pos;
    end
  end

  // The write is an AND-OR over the slots because no two of them hit the same place.
  always_ff @(posedge clk_i) begin
    if (state_q == G_SEND) begin
      if (a_valid_o && a_ready_i) begin
        for (int unsigned row = 0; row + 1 < NUM_LAYER; row++) begin
          norm_q[row] <= norm_q[row+1];
        end
      end
    end else begin
      for (int unsigned row = 0; row < NUM_LAYER; row++) begin
        for (int unsigned col = 0; col < NUM_LAYER; col++) begin
          automatic logic hit = 1'b0;
          automatic cplx18_t data = '0;
          for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
            automatic logic direct = n4_row_hot_q[slot][row] && n4_col_hot_q[slot][col];
            automatic logic mirror = n4_mirror_hot_q[slot][col] && n4_col_hot_q[slot][row];
            hit = hit | direct | mirror;
            data = data | ({$bits(cplx18_t) {direct}} & n4_value_q[slot]) |
                ({$bits(cplx18_t) {mirror}} & n4_mirror_q[slot]);
          end
          if (hit) begin
            norm_q[row][col] <= data;
          end
        end
      end
    end
  end

  // RAW STORE
  always_ff @(posedge clk_i) begin
    if (feeding_q) begin
      for (int unsigned slot = 0; slot + NORM_PAR < RAW_SLOTS; slot++) begin
        raw_q[slot] <= raw_q[slot+NORM_PAR];
      end
    end else if (raw_valid_q) begin
      raw_q[raw_pair_q] <= raw_new_q;
    end
  end

  // CONTROL
  logic [LAYER_W-1:0] send_row_q;
  logic               send_last;

  assign send_last = (send_row_q == LAYER_W'(NUM_LAYER - 1));
  assign g_ready_o = (state_q == G_IDLE);
  assign a_valid_o = (state_q == G_SEND);

  always_comb begin
    a_o      = '0;
    a_o.sb   = sb_q;
    a_o.row  = send_row_q;
    a_o.last = send_last;
    a_o.data = norm_q[0];
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      a_o.tshift[row] = t_q[row];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= G_IDLE;
      sb_q         <= '0;
      exp_q        <= '0;
      scale_step_q <= '0;
      norm_step_q  <= '0;
      feeding_q    <= 1'b0;
      send_row_q   <= '0;
    end else begin
      unique case (state_q)
        G_IDLE: begin
          if (accept) begin
            sb_q    <= g_sb_i;
            exp_q   <= g_exp_i;
            state_q <= G_PASS;
          end
        end
        G_PASS: begin
          if (pass_done_o) begin
            state_q <= G_COLLECT;
          end
        end
        G_COLLECT: begin
          if (result_count_q == (PAIR_W + 1)'(NUM_PAIR)) begin
            scale_step_q <= '0;
            state_q      <= G_SCALE;
          end
        end
        G_SCALE: begin
          scale_step_q <= scale_step_q + 2'd1;
          if (scale_step_q == 2'd3) begin
            norm_step_q <= '0;
            feeding_q   <= 1'b1;
            state_q     <= G_NORM;
          end
        end
        G_NORM: begin
          norm_step_q <= norm_step_q + STEP_W'(1);
          if (norm_step_q == STEP_W'(NORM_STEPS - 1)) begin
            feeding_q <= 1'b0;
          end
          if (norm_step_q == STEP_W'(NORM_STEPS + NORM_LAT)) begin
            send_row_q <= '0;
            state_q    <= G_SEND;
          end
        end
        G_SEND: begin
          if (a_ready_i) begin
            send_row_q <= send_row_q + LAYER_W'(1);
            if (send_last) begin
              state_q <= G_IDLE;
            end
          end
        end
        default: state_q <= G_IDLE;
      endcase
    end
  end

  // ASSERTIONS
  `BZF_ASSERT_INIT(a_pairs_fit_tag, NUM_PAIR <= (1 << TAG_W))
  `BZF_ASSERT_INIT(a_layers_grouped, (NUM_LAYER % 4) == 0 && MAX_GROUPS <= 4)
  `BZF_ASSERT_HANDSHAKE(a_g_in, g_valid_i, g_ready_o, {g_sb_i, g_exp_i})
  `BZF_ASSERT_HANDSHAKE(a_hrd, hrd_req_o, hrd_gnt_i, hrd_addr_o)
  `BZF_ASSERT_HANDSHAKE(a_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT_HANDSHAKE(a_arow, a_valid_o, a_ready_i, a_o)
  `BZF_ASSERT(a_pass_req_held, pass_req_o && !pass_gnt_i |=> pass_req_o)
  `BZF_ASSERT(a_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_row_expected, hrd_rvalid_i |-> rd_inflight_q && fifo_in_ready)
  `BZF_ASSERT(a_tree_expected, tree_valid_i |-> (state_q inside {G_PASS, G_COLLECT}) && sig_ready_q)
  `BZF_ASSERT(a_tree_tag_range, tree_valid_i |-> (int'(tree_i.tag) < NUM_PAIR))
  `BZF_ASSERT(a_tree_once, raw_valid_q |-> !seen_q[raw_pair_q])
  `BZF_ASSERT(a_tree_complete, (state_q == G_SCALE) |-> (&seen_q))
  `BZF_ASSERT(
      a_tree_fits,
      tree_valid_i |-> ((&tree_i.total.re[ACC_W-1:RAW_W-1]) || !(|tree_i.total.re[ACC_W-1:RAW_W-1])) && ((&tree_i.total.im[ACC_W-1:RAW_W-1]) || !(|tree_i.total.im[ACC_W-1:RAW_W-1])))
  `BZF_ASSERT(a_diag_positive, (state_q == G_SCALE) |-> !diag_negative)
  `BZF_ASSERT_KNOWN(a_valid_known, {g_ready_o, pass_req_o, issue_valid_o, hrd_req_o, a_valid_o})
  `BZF_COVER(c_issue_stall, issue_valid_o && !issue_ready_i)
  `BZF_COVER(c_hrd_stall, hrd_req_o && !hrd_gnt_i)
  `BZF_COVER(c_arow_stall, a_valid_o && !a_ready_i)

endmodule
