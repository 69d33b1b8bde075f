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
  localparam int unsigned NORM_LAT = 2;  // register stages ahead of the write into norm_q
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

  // Last normalization stage: round half away from zero and saturate to 18 bits.
  function automatic logic signed [MANT_W-1:0] round_sat(logic [Z_W-1:0] z, logic ovf, logic neg);
    logic [Z_W:0] rounded;
    logic [MANT_W-1:0] mag;
    rounded = ({1'b0, z} + (Z_W + 1)'(1)) >> 1;
    if (ovf || (rounded > (Z_W + 1)'(MANT_MAX))) begin
      mag = MANT_W'(MANT_MAX);
    end else begin
      mag = MANT_W'(rounded);
    end
    return neg ? -$signed(mag) : $signed(mag);
  endfunction

  gram_state_e             state_q;
  sb_t                     sb_q;
  exp_t                    exp_q;

  // SIGMA^2 ALIGNMENT
  logic        [      1:0] sig_stage_q;  // one-hot progress after admission
  logic signed [     10:0] sig_shift_q;
  logic        [     15:0] sig_mant_q;
  logic        [SIG_W-1:0] sig_q;
  logic        [SIG_W-1:0] sig_d;
  logic                    sig_ready_q;
  logic                    accept;
  logic        [     15:0] job_sig_mant;
  exp_t                    job_sig_exp;

  assign accept = g_valid_i && g_ready_o;
  assign job_sig_mant = jobs_i[sb_q.car][sb_q.jslot].sigma2_mant;
  assign job_sig_exp = jobs_i[sb_q.car][sb_q.jslot].sigma2_exp;

  always_comb begin
    logic [62:0] shifted;
    logic [16:0] rounded;
    int unsigned right;
    sig_d   = '0;
    shifted = '0;
    rounded = '0;
    right   = 0;
    if (sig_mant_q == '0) begin
      sig_d = '0;
    end else if (sig_shift_q >= 11'sd47) begin
      sig_d = {SIG_W{1'b1}};
    end else if (sig_shift_q >= 11'sd0) begin
      shifted = 63'(sig_mant_q) << sig_shift_q;
      sig_d   = (shifted > 63'({SIG_W{1'b1}})) ? {SIG_W{1'b1}} : SIG_W'(shifted);
    end else if (sig_shift_q >= -11'sd17) begin
      right   = unsigned'(-int'(sig_shift_q));
      rounded = (17'(sig_mant_q) + (17'(1) << (right - 1))) >> right;
      sig_d   = SIG_W'(rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_stage_q <= '0;
      sig_shift_q <= '0;
      sig_mant_q  <= '0;
      sig_q       <= '0;
      sig_ready_q <= 1'b0;
    end else begin
      sig_stage_q <= {sig_stage_q[0], accept};
      if (accept) begin
        sig_ready_q <= 1'b0;
      end
      if (sig_stage_q[0]) begin
        sig_mant_q  <= job_sig_mant;
        sig_shift_q <= 11'(job_sig_exp) + 11'sd30 - (11'(exp_q) <<< 1);
      end
      if (sig_stage_q[1]) begin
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
  logic  [LAYER_W-1:0] is_stat_q;
  logic  [LAYER_W-1:0] is_row_q;
  logic  [  SEG_W-1:0] is_seg_q;
  logic  [ PAIR_W-1:0] is_pair_q;
  logic                pass_own_q;
  hrow_t               stat_row_q;
  logic                issue_fire;
  logic                seg_last;
  logic                on_diag;

  assign seg_last      = (is_seg_q == SEG_W'(SEGS - 1));
  assign on_diag       = (is_row_q == is_stat_q);
  assign pass_req_o    = (state_q == G_PASS) && !pass_own_q;
  assign pass_age_o    = sb_q.age;
  assign issue_valid_o = (state_q == G_PASS) && pass_gnt_i && fifo_valid;
  assign issue_fire    = issue_valid_o && issue_ready_i;
  assign fifo_pop      = issue_fire && seg_last;
  assign pass_done_o   = issue_fire && seg_last && (is_pair_q == PAIR_W'(NUM_PAIR - 1));

  // The stationary row comes straight from the FIFO while row i itself streams.
  always_comb begin
    issue_o       = '0;
    issue_o.mode  = ARR_TREE;
    issue_o.first = (is_seg_q == '0);
    issue_o.last  = seg_last;
    issue_o.shift = '0;
    issue_o.tag   = tag_t'(is_pair_q);
    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      issue_o.a[lane] = widen(on_diag ? fifo_row[int'(is_seg_q)*NUM_LANE+lane] :
                              stat_row_q[int'(is_seg_q)*NUM_LANE+lane]);
      issue_o.b[lane] = conj18(widen(fifo_row[int'(is_seg_q)*NUM_LANE+lane]));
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
        if (issue_fire) begin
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
  logic      [NUM_PAIR-1:0] seen_q;
  logic      [    PAIR_W:0] result_count_q;
  raw_t                     raw_q          [RAW_SLOTS];
  raw_t                     raw_in;
  logic      [  PAIR_W-1:0] tree_pair;

  cplx_acc_t                tree_sum;

  assign tree_pair = tree_i.tag[PAIR_W-1:0];
  assign tree_sum  = tree_i.sum;

  always_comb begin
    raw_in.re = tree_sum.re[RAW_W-1:0];
    raw_in.im = tree_sum.im[RAW_W-1:0];
    if (PAIR_DIAG[tree_pair]) begin
      raw_in.re = raw_in.re + RAW_W'(sig_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q         <= '0;
      result_count_q <= '0;
    end else if (accept) begin
      seen_q         <= '0;
      result_count_q <= '0;
    end else if (tree_valid_i) begin
      seen_q[tree_pair] <= 1'b1;
      result_count_q    <= result_count_q + (PAIR_W + 1)'(1);
    end
  end

  // EQUILIBRATION SHIFTS
  logic    scale_step_q;
  tshift_t u_q           [NUM_LAYER];
  tshift_t t_q           [NUM_LAYER];
  tshift_t u_max;

  logic    diag_negative;

  always_comb begin
    diag_negative = 1'b0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      diag_negative |= raw_q[pair_index(row, row)].re[RAW_W-1];
    end
  end

  always_comb begin
    u_max = u_q[0];
    for (int unsigned row = 1; row < NUM_LAYER; row++) begin
      if (u_q[row] > u_max) begin
        u_max = u_q[row];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == G_SCALE) begin
      if (!scale_step_q) begin
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          automatic logic [SH_W-1:0] len = bit_length(raw_q[pair_index(row, row)].re[RAW_W-2:0]);
          u_q[row] <= $signed(TSHIFT_W'(len) - TSHIFT_W'(16)) >>> 1;
        end
      end else begin
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          t_q[row] <= (u_q[row] > u_max - TSHIFT_W'(15)) ? u_q[row] : u_max - TSHIFT_W'(15);
        end
      end
    end
  end

  // NORMALIZATION PIPELINE
  logic  [ STEP_W-1:0] norm_step_q;
  logic                n1_valid_q  [ NORM_PAR];
  logic  [LAYER_W-1:0] n1_row_q    [ NORM_PAR];
  logic  [LAYER_W-1:0] n1_col_q    [ NORM_PAR];
  logic  [   SH_W-1:0] n1_sh_q     [ NORM_PAR];
  logic  [  RAW_W-1:0] n1_mag_q    [ NORM_PAR] [2];
  logic                n1_neg_q    [ NORM_PAR] [2];
  logic                n2_valid_q  [ NORM_PAR];
  logic  [LAYER_W-1:0] n2_row_q    [ NORM_PAR];
  logic  [LAYER_W-1:0] n2_col_q    [ NORM_PAR];
  logic  [    Z_W-1:0] n2_z_q      [ NORM_PAR] [2];
  logic                n2_ovf_q    [ NORM_PAR] [2];
  logic                n2_neg_q    [ NORM_PAR] [2];
  krow_t               norm_q      [NUM_LAYER];
  logic                feeding;

  assign feeding = (state_q == G_NORM) && (norm_step_q < STEP_W'(NORM_STEPS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        n1_valid_q[slot] <= 1'b0;
        n2_valid_q[slot] <= 1'b0;
      end
    end else begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        n1_valid_q[slot] <= feeding && ((int'(norm_step_q) * NORM_PAR + slot) < NUM_PAIR);
        n2_valid_q[slot] <= n1_valid_q[slot];
      end
    end
  end

  // Stage 1 takes the raw entries at the head of raw_q, which shifts by NORM_PAR each step.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic int unsigned pair = feeding ? int'(norm_step_q) * NORM_PAR + slot : slot;
      automatic logic [LAYER_W-1:0] row = PAIR_ROW[pair];
      automatic logic [LAYER_W-1:0] col = PAIR_COL[pair];
      automatic
      logic signed [TSHIFT_W:0]
      total = (TSHIFT_W + 1)'(t_q[row]) + (TSHIFT_W + 1)'(t_q[col]);
      n1_row_q[slot]    <= row;
      n1_col_q[slot]    <= col;
      n1_sh_q[slot]     <= SH_W'(total + (TSHIFT_W + 1)'(16));
      n1_neg_q[slot][0] <= raw_q[slot].re[RAW_W-1];
      n1_neg_q[slot][1] <= raw_q[slot].im[RAW_W-1];
      n1_mag_q[slot][0] <= raw_q[slot].re[RAW_W-1] ? RAW_W'(-raw_q[slot].re) : raw_q[slot].re;
      n1_mag_q[slot][1] <= raw_q[slot].im[RAW_W-1] ? RAW_W'(-raw_q[slot].im) : raw_q[slot].im;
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

  // Stage 3 writes the entry and its conjugate mirror.
  always_ff @(posedge clk_i) begin
    if (state_q == G_SEND) begin
      if (a_valid_o && a_ready_i) begin
        for (int unsigned row = 0; row + 1 < NUM_LAYER; row++) begin
          norm_q[row] <= norm_q[row+1];
        end
      end
    end else begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        if (n2_valid_q[slot]) begin
          automatic cplx18_t value;
          value.re = round_sat(n2_z_q[slot][0], n2_ovf_q[slot][0], n2_neg_q[slot][0]);
          value.im = round_sat(n2_z_q[slot][1], n2_ovf_q[slot][1], n2_neg_q[slot][1]);
          norm_q[n2_row_q[slot]][n2_col_q[slot]] <= value;
          if (n2_row_q[slot] != n2_col_q[slot]) begin
            norm_q[n2_col_q[slot]][n2_row_q[slot]] <= conj18(value);
          end
        end
      end
    end
  end

  // RAW STORE
  always_ff @(posedge clk_i) begin
    if (feeding) begin
      for (int unsigned slot = 0; slot + NORM_PAR < RAW_SLOTS; slot++) begin
        raw_q[slot] <= raw_q[slot+NORM_PAR];
      end
    end else if (tree_valid_i) begin
      raw_q[tree_pair] <= raw_in;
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
      scale_step_q <= 1'b0;
      norm_step_q  <= '0;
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
            scale_step_q <= 1'b0;
            state_q      <= G_SCALE;
          end
        end
        G_SCALE: begin
          scale_step_q <= 1'b1;
          if (scale_step_q) begin
            norm_step_q <= '0;
            state_q     <= G_NORM;
          end
        end
        G_NORM: begin
          norm_step_q <= norm_step_q + STEP_W'(1);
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
  `BZF_ASSERT_HANDSHAKE(a_g_in, g_valid_i, g_ready_o, {g_sb_i, g_exp_i})
  `BZF_ASSERT_HANDSHAKE(a_hrd, hrd_req_o, hrd_gnt_i, hrd_addr_o)
  `BZF_ASSERT_HANDSHAKE(a_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT_HANDSHAKE(a_arow, a_valid_o, a_ready_i, a_o)
  `BZF_ASSERT(a_pass_req_held, pass_req_o && !pass_gnt_i |=> pass_req_o)
  `BZF_ASSERT(a_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_row_expected, hrd_rvalid_i |-> rd_inflight_q && fifo_in_ready)
  `BZF_ASSERT(a_tree_expected, tree_valid_i |-> (state_q inside {G_PASS, G_COLLECT}) && sig_ready_q)
  `BZF_ASSERT(a_tree_tag_range, tree_valid_i |-> (int'(tree_i.tag) < NUM_PAIR))
  `BZF_ASSERT(a_tree_once, tree_valid_i |-> !seen_q[tree_pair])
  `BZF_ASSERT(a_tree_complete, (state_q == G_SCALE) |-> (&seen_q))
  `BZF_ASSERT(
      a_tree_fits,
      tree_valid_i |-> ((&tree_sum.re[ACC_W-1:RAW_W-1]) || !(|tree_sum.re[ACC_W-1:RAW_W-1])) && ((&tree_sum.im[ACC_W-1:RAW_W-1]) || !(|tree_sum.im[ACC_W-1:RAW_W-1])))
  `BZF_ASSERT(a_diag_positive, (state_q == G_SCALE) |-> !diag_negative)
  `BZF_ASSERT_KNOWN(a_valid_known, {g_ready_o, pass_req_o, issue_valid_o, hrd_req_o, a_valid_o})
  `BZF_COVER(c_issue_stall, issue_valid_o && !issue_ready_i)
  `BZF_COVER(c_hrd_stall, hrd_req_o && !hrd_gnt_i)
  `BZF_COVER(c_arow_stall, a_valid_o && !a_ready_i)

endmodule
