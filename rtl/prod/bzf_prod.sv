// Weight product W = H^H X on the MAC array with per-layer power normalization.
module bzf_prod
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  job_table_t    jobs_i,

  // dispatch from sched
  input  logic          p_valid_i,
  output logic          p_ready_o,
  input  p_start_t      p_i,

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

  // H rows
  output logic          hrd_req_o,
  output hrow_addr_t    hrd_addr_o,
  input  logic          hrd_gnt_i,
  input  logic          hrd_rvalid_i,
  input  hrow_t         hrd_rdata_i,

  // X columns
  output logic          aux_req_o,
  output aux_req_t      aux_o,
  input  logic          aux_gnt_i,
  input  logic          aux_rvalid_i,
  input  krow_t         aux_rdata_i,

  // column and target reciprocal square roots
  output logic          rcp_valid_o,
  input  logic          rcp_ready_i,
  output rcp_req_t      rcp_o,
  input  logic          rcp_resp_valid_i,
  input  rcp_resp_t     rcp_resp_i,

  // W beats to wr
  input  logic          wr_space_i,
  output logic          w_valid_o,
  input  logic          w_ready_i,
  output w_beat_t       w_o,

  output logic          done_valid_o,
  output sb_t           done_o
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned L = NUM_LANE;
  localparam int unsigned M = NUM_ANT;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned COL_CNT_W = $clog2(K + 1);
  localparam int unsigned NBANK = 4;  // arriving, summing, waiting for 1/sqrt, draining
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned CHUNK = 4;  // entries summed or drained per cycle
  localparam int unsigned CHUNKS = M / CHUNK;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned SEG_CHUNKS = L / CHUNK;
  localparam int unsigned BEAT_ENTRIES = AXI_DW / ENTRY_BITS;
  localparam int unsigned BEAT_CHUNKS = BEAT_ENTRIES / CHUNK;
  localparam int unsigned SLOT_W = (BEAT_CHUNKS > 1) ? $clog2(BEAT_CHUNKS) : 1;
  localparam int unsigned BEAT_CNT_W = $clog2(SUB_BEATS + 1);
  localparam int unsigned MW = 20;  // stored lane sum mantissa
  localparam int unsigned ESEG_W = $clog2(ACC_W + 1);
  localparam int unsigned SQ_W = 2 * MW + 2;
  localparam int unsigned PW_W = SQ_W + $clog2(SEG_CHUNKS) + 1;
  localparam int unsigned PROD_W = MW + RECIP_W + 1;
  localparam int unsigned SH_W = 13;
  localparam int unsigned HFIFO_DEPTH = 3;
  localparam int unsigned OFIFO_DEPTH = 4;
  localparam tag_t TARGET_TAG = 8'h80;

  typedef logic signed [SH_W-1:0] shift_t;
  typedef logic [ESEG_W-1:0] eseg_t;

  typedef struct packed {
    logic signed [MW-1:0] im;
    logic signed [MW-1:0] re;
  } cplxm_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } cplxp_t;

  typedef struct packed {
    logic                          zero;  // column scale is zero
    logic [RECIP_W-1:0]            mant;
    shift_t                        exp;
  } scale_t;

  typedef struct packed {
    logic [RECIP_W-1:0]            mant;
    logic signed [RECIP_EXP_W-1:0] exp;
    logic [BANK_W-1:0]             bank;
  } col_req_t;

  typedef struct packed {
    logic              last;
    logic [AXI_DW-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_ZERO
  } prod_state_e;

  `BZF_ASSERT_INIT(a_prod_chunks_fit, (L % CHUNK) == 0 && (BEAT_ENTRIES % CHUNK) == 0 && K <= 32)

  // HELPERS
  function automatic logic [6:0] bit_length(logic [ACC_W-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < ACC_W; b++) begin
      if (value[b]) begin
        bit_length = 7'(b + 1);
      end
    end
  endfunction

  // Shift right with rounding to nearest, ties away from zero, saturated to 16 bits.
  function automatic logic signed [IN_W-1:0] round_out(logic signed [PROD_W-1:0] value, shift_t amount);
    logic signed [PROD_W:0] biased;
    logic signed [PROD_W:0] shifted;
    logic signed [PROD_W:0] limit;
    limit = (PROD_W + 1)'((1 << (IN_W - 1)) - 1);
    if (amount >= $signed(SH_W'(PROD_W))) begin
      return '0;
    end
    if (amount <= 0) begin
      shifted = (value == '0) ? '0 : (value < 0) ? -limit : limit;
    end else begin
      biased = (PROD_W + 1)'(value) + ((PROD_W + 1)'(1) <<< (amount - 1)) -
               (PROD_W + 1)'(value[PROD_W-1]);
      shifted = biased >>> amount;
    end
    if (shifted > limit) begin
      return IN_W'(limit);
    end
    if (shifted < -limit) begin
      return IN_W'(-limit);
    end
    return IN_W'(shifted);
  endfunction

  function automatic logic signed [PROD_W-1:0] scale_mul(logic signed [MW-1:0] value,
                                                     logic [RECIP_W-1:0] mant);
    logic signed [PROD_W-1:0] wide_value;
    logic signed [PROD_W-1:0] wide_mant;
    wide_value = PROD_W'(value);
    wide_mant = PROD_W'({1'b0, mant});
    return wide_value * wide_mant;
  endfunction

  function automatic logic [SQ_W-1:0] square(logic signed [MW-1:0] value);
    logic signed [SQ_W-1:0] wide;
    wide = SQ_W'(value);
    return SQ_W'(wide * wide);
  endfunction

  // Smallest e with mant * 2^exp <= 2^(2e).
  function automatic exp_t output_exponent(logic [15:0] mant, exp_t exp);
    logic signed [9:0] total;
    logic signed [9:0] half;
    if (mant == '0) begin
      return exp_t'(-128);
    end
    total = 10'(exp) + 10'(bit_length(ACC_W'(mant - 16'd1)));
    half = (total + 10'sd1) >>> 1;
    if (half > 10'sd127) begin
      return exp_t'(127);
    end
    if (half < -10'sd128) begin
      return exp_t'(-128);
    end
    return exp_t'(half);
  endfunction

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // SUBBAND CONTEXT
  prod_state_e                 state_q;
  sb_t                         sb_q;
  rec_info_t                   info_q;
  tvec_t                       tshift_q;
  tshift_t                     tmax_q;
  logic [15:0]                 target_mant_q;
  exp_t                        target_exp_q;
  logic                        accept;
  logic                        sub_end;
  logic                        target_pending_q;
  logic                        sqrt_stage_q;
  logic [16+RECIP_W-1:0]       sqrt_prod_q;
  logic signed [SH_W-1:0]      sqrt_exp_q;
  logic [RECIP_W-1:0]          sqrt_mant_q;
  logic signed [SH_W-1:0]      sqrt_shift_q;
  logic                        sqrt_zero_q;
  logic [15:0]                 job_target_mant;
  exp_t                        job_target_exp;
  tshift_t                     tmax;

  assign p_ready_o = live_q && (state_q == ST_IDLE);
  assign accept = p_valid_i && p_ready_o;
  assign job_target_mant = jobs_i[p_i.sb.car][p_i.sb.jslot].target_mant;
  assign job_target_exp = jobs_i[p_i.sb.car][p_i.sb.jslot].target_exp;

  always_comb begin
    tmax = p_i.tshift[0];
    for (int unsigned i = 1; i < K; i++) begin
      if (p_i.tshift[i] > tmax) begin
        tmax = p_i.tshift[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      sb_q          <= '0;
      info_q        <= '0;
      tshift_q      <= '0;
      tmax_q        <= '0;
      target_mant_q <= '0;
      target_exp_q  <= '0;
    end else begin
      if (accept) begin
        state_q         <= p_i.zero ? ST_ZERO : ST_RUN;
        sb_q            <= p_i.sb;
        tshift_q        <= p_i.tshift;
        tmax_q          <= tmax;
        target_mant_q   <= job_target_mant;
        target_exp_q    <= job_target_exp;
        info_q          <= p_i.info;
        info_q.result   <= p_i.zero ? RES_SINGULAR : RES_WEIGHTS;
        info_q.cause    <= CAUSE_NONE;
        info_q.e_out    <= output_exponent(job_target_mant, job_target_exp);
      end else if (sub_end) begin
        state_q <= ST_IDLE;
      end
    end
  end

  // X COLUMN PREFETCH, two column registers
  krow_t                       xcol_q[2];
  logic [1:0]                  xcol_valid_q;
  logic [COL_CNT_W-1:0]        x_next_q;
  logic                        x_wait_q;
  logic                        x_wait_slot_q;
  logic                        col_used;  // last issue of a column

  assign aux_req_o = (state_q == ST_RUN) && (x_next_q < COL_CNT_W'(K)) && !x_wait_q &&
                     !xcol_valid_q[x_next_q[0]];
  always_comb begin
    aux_o      = '0;
    aux_o.we   = 1'b0;
    aux_o.car  = sb_q.car;
    aux_o.ctx  = sb_q.ctx;
    aux_o.word = x_next_q[LAYER_W-1:0];
  end

  // ISSUE CONTROL
  logic                        pass_active_q;
  logic                        pass_started_q;
  logic                        done_pulse_q;
  logic [LAYER_W-1:0]          iss_row_q;
  logic [SEG_W-1:0]            iss_seg_q;
  logic [LAYER_W-1:0]          iss_col_q;
  logic                        issue_fire;
  logic                        issue_final;
  logic                        hfifo_valid;
  logic [L*ENTRY_BITS-1:0]     hfifo_data;
  cplx16_t [L-1:0]             hseg;

  assign pass_age_o = sb_q.age;
  assign pass_req_o = (state_q == ST_RUN) && !pass_started_q && xcol_valid_q[0] && wr_space_i;
  assign issue_valid_o = pass_active_q && pass_gnt_i && hfifo_valid && xcol_valid_q[iss_col_q[0]];
  assign issue_fire = issue_valid_o && issue_ready_i;
  assign issue_final = (iss_col_q == LAYER_W'(K - 1)) && (iss_seg_q == SEG_W'(SEGS - 1)) &&
                       (iss_row_q == LAYER_W'(K - 1));
  assign col_used = issue_fire && (iss_seg_q == SEG_W'(SEGS - 1)) &&
                    (iss_row_q == LAYER_W'(K - 1));
  assign pass_done_o = issue_fire && issue_final;
  assign hseg = hfifo_data;

  // lane l multiplies conj(H[i][seg*L + l]) by X[i][k]
  always_comb begin
    issue_o = '0;
    issue_o.mode = ARR_LANE;
    issue_o.first = (iss_row_q == '0);
    issue_o.last = (iss_row_q == LAYER_W'(K - 1));
    issue_o.shift = SHIFT_W'(tmax_q - tshift_q[iss_row_q]);
    issue_o.tag = {3'(iss_seg_q), 5'(iss_col_q)};
    for (int unsigned l = 0; l < L; l++) begin
      issue_o.a[l].re = MANT_W'(hseg[l].re);
      issue_o.a[l].im = -MANT_W'(hseg[l].im);
      issue_o.b[l] = xcol_q[iss_col_q[0]][iss_row_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q  <= 1'b0;
      pass_started_q <= 1'b0;
      done_pulse_q   <= 1'b0;
      iss_row_q      <= '0;
      iss_seg_q      <= '0;
      iss_col_q      <= '0;
      xcol_valid_q   <= '0;
      x_next_q       <= '0;
      x_wait_q       <= 1'b0;
      x_wait_slot_q  <= 1'b0;
    end else begin
      done_pulse_q <= pass_done_o || (accept && p_i.zero);
      if (accept) begin
        pass_started_q <= 1'b0;
        iss_row_q      <= '0;
        iss_seg_q      <= '0;
        iss_col_q      <= '0;
        x_next_q       <= '0;
      end
      if (pass_req_o && pass_gnt_i) begin
        pass_active_q  <= 1'b1;
        pass_started_q <= 1'b1;
      end
      if (issue_fire) begin
        if (iss_row_q == LAYER_W'(K - 1)) begin
          iss_row_q <= '0;
          if (iss_seg_q == SEG_W'(SEGS - 1)) begin
            iss_seg_q <= '0;
            iss_col_q <= iss_col_q + LAYER_W'(1);
          end else begin
            iss_seg_q <= iss_seg_q + SEG_W'(1);
          end
        end else begin
          iss_row_q <= iss_row_q + LAYER_W'(1);
        end
        if (issue_final) begin
          pass_active_q <= 1'b0;
        end
      end

      if (aux_req_o && aux_gnt_i) begin
        x_wait_q      <= 1'b1;
        x_wait_slot_q <= x_next_q[0];
        x_next_q      <= x_next_q + COL_CNT_W'(1);
      end
      if (aux_rvalid_i) begin
        x_wait_q <= 1'b0;
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (aux_rvalid_i && x_wait_slot_q == slot[0]) begin
          xcol_valid_q[slot] <= 1'b1;
        end else if (col_used && iss_col_q[0] == slot[0]) begin
          xcol_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aux_rvalid_i) begin
      xcol_q[x_wait_slot_q] <= aux_rdata_i;
    end
  end

  // H ROW READS into a short FIFO ahead of the issue
  logic [$clog2(P_CYCLES+1)-1:0] rd_left_q;
  logic [LAYER_W-1:0]          rd_row_q;
  logic [SEG_W-1:0]            rd_seg_q;
  logic                        rd_inflight_q;
  logic [SEG_W-1:0]            rd_inflight_seg_q;
  logic [$clog2(HFIFO_DEPTH+1)-1:0] hfifo_count;
  logic [L*ENTRY_BITS-1:0]     hfifo_in;
  logic                        hfifo_in_ready;
  logic [ROW_BITS-1:0]         hrow_flat;

  assign hrd_req_o = pass_active_q && (rd_left_q != '0) &&
                     (32'(hfifo_count) + 32'(rd_inflight_q) < HFIFO_DEPTH);
  assign hrd_addr_o = '{car: sb_q.car, ctx: sb_q.ctx, row: rd_row_q};
  assign hrow_flat = hrd_rdata_i;
  assign hfifo_in = hrow_flat[32'(rd_inflight_seg_q)*L*ENTRY_BITS+:L*ENTRY_BITS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_left_q         <= '0;
      rd_row_q          <= '0;
      rd_seg_q          <= '0;
      rd_inflight_q     <= 1'b0;
      rd_inflight_seg_q <= '0;
    end else begin
      if (accept) begin
        rd_left_q <= p_i.zero ? '0 : ($clog2(P_CYCLES + 1))'(P_CYCLES);
        rd_row_q  <= '0;
        rd_seg_q  <= '0;
      end
      rd_inflight_q <= hrd_req_o && hrd_gnt_i;
      if (hrd_req_o && hrd_gnt_i) begin
        rd_inflight_seg_q <= rd_seg_q;
        rd_left_q         <= rd_left_q - 1'b1;
        if (rd_row_q == LAYER_W'(K - 1)) begin
          rd_row_q <= '0;
          rd_seg_q <= (rd_seg_q == SEG_W'(SEGS - 1)) ? '0 : rd_seg_q + SEG_W'(1);
        end else begin
          rd_row_q <= rd_row_q + LAYER_W'(1);
        end
      end
    end
  end

  bzf_fifo #(
    .WIDTH (L * ENTRY_BITS),
    .DEPTH (HFIFO_DEPTH)
  ) u_hfifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (hrd_rvalid_i),
    .in_ready_o  (hfifo_in_ready),
    .in_data_i   (hfifo_in),
    .out_valid_o (hfifo_valid),
    .out_ready_i (issue_fire),
    .out_data_o  (hfifo_data),
    .count_o     (hfifo_count)
  );

  // COLUMN BANKS
  cplxm_t                      bank_q[NBANK][M];
  eseg_t                       eseg_q[NBANK][SEGS];
  scale_t                      scale_q[NBANK];
  logic [NBANK-1:0]            scale_valid_q;
  logic [COL_CNT_W-1:0]        cap_col_q;  // columns fully captured
  logic [SEG_W-1:0]            cap_seg_q;
  logic [COL_CNT_W-1:0]        drain_col_q;  // columns fully drained
  logic [BANK_W-1:0]           cap_bank;
  logic                        capture;
  logic [ACC_W-1:0]            lane_or;
  eseg_t                       cap_eseg;

  assign cap_bank = cap_col_q[BANK_W-1:0];
  assign lane_ready_o = live_q && (state_q == ST_RUN) &&
                        (32'(cap_col_q) - 32'(drain_col_q) < NBANK);
  assign capture = lane_valid_i && lane_ready_o;

  // The OR of all magnitudes (one's complement for negatives) has the bit length
  // of the largest entry, so the segment exponent needs no compare tree.
  always_comb begin
    lane_or = '0;
    for (int unsigned l = 0; l < L; l++) begin
      lane_or |= lane_i.sums[l].re[ACC_W-1] ? ~lane_i.sums[l].re : lane_i.sums[l].re;
      lane_or |= lane_i.sums[l].im[ACC_W-1] ? ~lane_i.sums[l].im : lane_i.sums[l].im;
    end
    cap_eseg = (bit_length(lane_or) > 7'(MW - 1)) ? eseg_t'(bit_length(lane_or) - 7'(MW - 1)) : '0;
  end

  // Floor is used here. It costs at most 2^-19 of the segment maximum.
  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int unsigned l = 0; l < L; l++) begin
        bank_q[cap_bank][32'(cap_seg_q)*L+l].re <= MW'(lane_i.sums[l].re >>> cap_eseg);
        bank_q[cap_bank][32'(cap_seg_q)*L+l].im <= MW'(lane_i.sums[l].im >>> cap_eseg);
      end
      eseg_q[cap_bank][cap_seg_q] <= cap_eseg;
    end
  end

  // POWER, CHUNK entries a cycle
  logic [COL_CNT_W-1:0]        pow_col_q;
  logic [CHUNK_W-1:0]          pow_chunk_q;
  logic                        pow_go;
  logic                        p_adv;
  logic                        sq_valid_q;
  logic                        sq_first_q;
  logic                        sq_last_q;
  logic [SEG_W-1:0]            sq_seg_q;
  logic [BANK_W-1:0]           sq_bank_q;
  logic [SQ_W+1:0]             sq_sum_q;
  logic [PW_W-1:0]             acc_q[SEGS];
  logic                        p2_valid_q;
  logic [BANK_W-1:0]           p2_bank_q;
  col_req_t                    p2_req;
  logic                        creq_in_ready;
  logic                        creq_valid;
  col_req_t                    creq;
  logic [SQ_W+1:0]             chunk_sq;

  assign p_adv = !(p2_valid_q && !creq_in_ready);
  assign pow_go = p_adv && (pow_col_q < cap_col_q);

  always_comb begin
    chunk_sq = '0;
    for (int unsigned e = 0; e < CHUNK; e++) begin
      automatic cplxm_t entry = bank_q[pow_col_q[BANK_W-1:0]][32'(pow_chunk_q)*CHUNK+e];
      chunk_sq += (SQ_W + 2)'(square(entry.re)) + (SQ_W + 2)'(square(entry.im));
    end
  end

  // Both segments are aligned to the larger exponent and cut to RECIP_W bits.
  always_comb begin
    automatic eseg_t ecol = eseg_q[p2_bank_q][0];
    automatic logic [PW_W:0] power = '0;
    automatic logic [6:0] length;
    automatic logic [6:0] drop;
    for (int unsigned s = 1; s < SEGS; s++) begin
      if (eseg_q[p2_bank_q][s] > ecol) begin
        ecol = eseg_q[p2_bank_q][s];
      end
    end
    for (int unsigned s = 0; s < SEGS; s++) begin
      power += (PW_W + 1)'(acc_q[s] >> (2 * (ecol - eseg_q[p2_bank_q][s])));
    end
    length = bit_length(ACC_W'(power));
    drop = (length > 7'(RECIP_W)) ? length - 7'(RECIP_W) : '0;
    p2_req.mant = RECIP_W'(power >> drop);
    p2_req.exp = RECIP_EXP_W'(drop) + RECIP_EXP_W'(2 * ecol);
    p2_req.bank = p2_bank_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_col_q   <= '0;
      pow_chunk_q <= '0;
      sq_valid_q  <= 1'b0;
      sq_first_q  <= 1'b0;
      sq_last_q   <= 1'b0;
      sq_seg_q    <= '0;
      sq_bank_q   <= '0;
      sq_sum_q    <= '0;
      p2_valid_q  <= 1'b0;
      p2_bank_q   <= '0;
      for (int unsigned s = 0; s < SEGS; s++) begin
        acc_q[s] <= '0;
      end
    end else begin
      if (accept) begin
        pow_col_q   <= '0;
        pow_chunk_q <= '0;
      end else if (pow_go) begin
        pow_chunk_q <= (pow_chunk_q == CHUNK_W'(CHUNKS - 1)) ? '0 : pow_chunk_q + CHUNK_W'(1);
        if (pow_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          pow_col_q <= pow_col_q + COL_CNT_W'(1);
        end
      end
      if (p_adv) begin
        sq_valid_q <= pow_go;
        sq_first_q <= pow_chunk_q == '0;
        sq_last_q  <= pow_chunk_q == CHUNK_W'(CHUNKS - 1);
        sq_seg_q   <= SEG_W'(32'(pow_chunk_q) >> $clog2(SEG_CHUNKS));
        sq_bank_q  <= pow_col_q[BANK_W-1:0];
        sq_sum_q   <= chunk_sq;
        p2_valid_q <= sq_valid_q && sq_last_q;
        p2_bank_q  <= sq_bank_q;
        if (sq_valid_q) begin
          for (int unsigned s = 0; s < SEGS; s++) begin
            if (sq_first_q) begin
              acc_q[s] <= (s == 32'(sq_seg_q)) ? PW_W'(sq_sum_q) : '0;
            end else if (s == 32'(sq_seg_q)) begin
              acc_q[s] <= acc_q[s] + PW_W'(sq_sum_q);
            end
          end
        end
      end
    end
  end

  bzf_fifo #(
    .WIDTH ($bits(col_req_t)),
    .DEPTH (2)
  ) u_creq_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (p2_valid_q),
    .in_ready_o  (creq_in_ready),
    .in_data_i   (p2_req),
    .out_valid_o (creq_valid),
    .out_ready_i (rcp_ready_i && !target_pending_q),
    .out_data_o  (creq),
    // verilator lint_off PINCONNECTEMPTY
    .count_o     ()  // occupancy is not needed here
    // verilator lint_on PINCONNECTEMPTY
  );

  // RECIPROCAL SQUARE ROOTS, the target first

  assign rcp_valid_o = target_pending_q || creq_valid;
  always_comb begin
    rcp_o = '0;
    rcp_o.op = RCP_RSQRT;
    if (target_pending_q) begin
      rcp_o.mant = (RECIP_W + 1)'(target_mant_q);
      rcp_o.exp = RECIP_EXP_W'(target_exp_q);
      rcp_o.tag = TARGET_TAG;
    end else begin
      rcp_o.mant = (RECIP_W + 1)'(creq.mant);
      rcp_o.exp = creq.exp;
      rcp_o.tag = tag_t'(creq.bank);
    end
  end

  // sqrt(P) = P / sqrt(P), kept as an 18-bit mantissa
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_pending_q <= 1'b0;
      sqrt_stage_q     <= 1'b0;
      sqrt_prod_q      <= '0;
      sqrt_exp_q       <= '0;
      sqrt_mant_q      <= '0;
      sqrt_shift_q     <= '0;
      sqrt_zero_q      <= 1'b0;
    end else begin
      if (accept && !p_i.zero) begin
        target_pending_q <= 1'b1;
      end else if (target_pending_q && rcp_ready_i) begin
        target_pending_q <= 1'b0;
      end
      sqrt_stage_q <= 1'b0;
      if (rcp_resp_valid_i && rcp_resp_i.tag == TARGET_TAG) begin
        sqrt_stage_q <= 1'b1;
        sqrt_zero_q  <= rcp_resp_i.err;
        sqrt_prod_q  <= target_mant_q * rcp_resp_i.mant;
        sqrt_exp_q   <= SH_W'(target_exp_q) + SH_W'(rcp_resp_i.exp);
      end
      if (sqrt_stage_q) begin
        automatic logic [6:0] drop = bit_length(ACC_W'(sqrt_prod_q)) - 7'(RECIP_W);
        sqrt_mant_q  <= RECIP_W'(sqrt_prod_q >> drop);
        sqrt_shift_q <= sqrt_exp_q + SH_W'(drop) + SH_W'(RECIP_W) + SH_W'(IN_W - 1) -
                        SH_W'(info_q.e_out);
      end
    end
  end

  // column scale = sqrt(P) / sqrt(power) * 2^(15 - e_out)
  always_ff @(posedge clk_i) begin
    if (rcp_resp_valid_i && rcp_resp_i.tag != TARGET_TAG) begin
      automatic logic [2*RECIP_W-1:0] product = rcp_resp_i.mant * sqrt_mant_q;
      scale_q[rcp_resp_i.tag[BANK_W-1:0]].zero <= rcp_resp_i.err || sqrt_zero_q;
      scale_q[rcp_resp_i.tag[BANK_W-1:0]].mant <= RECIP_W'(product >> RECIP_W);
      scale_q[rcp_resp_i.tag[BANK_W-1:0]].exp  <= SH_W'(rcp_resp_i.exp) + sqrt_shift_q;
    end
  end

  // DRAIN, CHUNK entries a cycle into W beats
  logic [CHUNK_W-1:0]          drain_chunk_q;
  logic [BANK_W-1:0]           drain_bank;
  logic                        drain_go;
  logic                        d_adv;
  logic                        d1_valid_q;
  logic                        d1_beat_end_q;
  logic                        d1_sub_last_q;
  logic [SLOT_W-1:0]           d1_slot_q;
  shift_t                      d1_shift_q;
  logic                        d1_zero_q;
  cplxp_t                      d1_prod_q[CHUNK];
  logic                        d2_valid_q;
  logic                        d2_beat_end_q;
  logic                        d2_sub_last_q;
  logic [SLOT_W-1:0]           d2_slot_q;
  cplx16_t [CHUNK-1:0]         d2_out_q;
  cplx16_t [BEAT_ENTRIES-1:0]  beat_q;
  beat_t                       beat_in;
  logic                        ofifo_in_valid;
  logic                        ofifo_in_ready;
  logic                        zero_push;
  logic [BEAT_CNT_W-1:0]       zero_beats_q;
  logic [SEG_W-1:0]            drain_seg;
  beat_t                       ofifo_out;

  assign drain_bank = drain_col_q[BANK_W-1:0];
  assign d_adv = !(d2_valid_q && d2_beat_end_q && !ofifo_in_ready);
  assign drain_go = d_adv && (state_q == ST_RUN) && (drain_col_q < COL_CNT_W'(K)) &&
                    scale_valid_q[drain_bank];
  assign drain_seg = SEG_W'(32'(drain_chunk_q) >> $clog2(SEG_CHUNKS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_col_q     <= '0;
      cap_seg_q     <= '0;
      drain_col_q   <= '0;
      drain_chunk_q <= '0;
      scale_valid_q <= '0;
      d1_valid_q    <= 1'b0;
      d1_beat_end_q <= 1'b0;
      d1_sub_last_q <= 1'b0;
      d1_slot_q     <= '0;
      d1_shift_q    <= '0;
      d1_zero_q     <= 1'b0;
      d2_valid_q    <= 1'b0;
      d2_beat_end_q <= 1'b0;
      d2_sub_last_q <= 1'b0;
      d2_slot_q     <= '0;
      zero_beats_q  <= '0;
    end else begin
      if (accept) begin
        cap_col_q     <= '0;
        cap_seg_q     <= '0;
        drain_col_q   <= '0;
        drain_chunk_q <= '0;
        zero_beats_q  <= p_i.zero ? BEAT_CNT_W'(SUB_BEATS) : '0;
      end
      if (zero_push && ofifo_in_ready) begin
        zero_beats_q <= zero_beats_q - 1'b1;
      end
      if (capture) begin
        if (cap_seg_q == SEG_W'(SEGS - 1)) begin
          cap_seg_q <= '0;
          cap_col_q <= cap_col_q + COL_CNT_W'(1);
        end else begin
          cap_seg_q <= cap_seg_q + SEG_W'(1);
        end
      end
      for (int unsigned b = 0; b < NBANK; b++) begin
        if (rcp_resp_valid_i && rcp_resp_i.tag == tag_t'(b)) begin
          scale_valid_q[b] <= 1'b1;
        end else if (drain_go && drain_bank == BANK_W'(b) &&
                     drain_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          scale_valid_q[b] <= 1'b0;
        end
      end
      if (drain_go) begin
        drain_chunk_q <= (drain_chunk_q == CHUNK_W'(CHUNKS - 1)) ? '0 : drain_chunk_q + CHUNK_W'(1);
        if (drain_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          drain_col_q <= drain_col_q + COL_CNT_W'(1);
        end
      end
      if (d_adv) begin
        d1_valid_q    <= drain_go;
        d1_beat_end_q <= (32'(drain_chunk_q) & (BEAT_CHUNKS - 1)) == BEAT_CHUNKS - 1;
        d1_sub_last_q <= (drain_col_q == COL_CNT_W'(K - 1)) &&
                         (drain_chunk_q == CHUNK_W'(CHUNKS - 1));
        d1_slot_q     <= SLOT_W'(32'(drain_chunk_q) & (BEAT_CHUNKS - 1));
        d1_shift_q    <= -(scale_q[drain_bank].exp + shift_t'(eseg_q[drain_bank][drain_seg]));
        d1_zero_q     <= scale_q[drain_bank].zero;
        d2_valid_q    <= d1_valid_q;
        d2_beat_end_q <= d1_beat_end_q;
        d2_sub_last_q <= d1_sub_last_q;
        d2_slot_q     <= d1_slot_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        automatic cplxm_t entry = bank_q[drain_bank][32'(drain_chunk_q)*CHUNK+e];
        d1_prod_q[e].re <= scale_mul(entry.re, scale_q[drain_bank].mant);
        d1_prod_q[e].im <= scale_mul(entry.im, scale_q[drain_bank].mant);
        d2_out_q[e].re  <= d1_zero_q ? '0 : round_out(d1_prod_q[e].re, d1_shift_q);
        d2_out_q[e].im  <= d1_zero_q ? '0 : round_out(d1_prod_q[e].im, d1_shift_q);
      end
      if (d2_valid_q) begin
        for (int unsigned e = 0; e < CHUNK; e++) begin
          beat_q[32'(d2_slot_q)*CHUNK+e] <= d2_out_q[e];
        end
      end
    end
  end

  // OUTPUT BEATS
  assign zero_push = (state_q == ST_ZERO) && (zero_beats_q != '0);
  assign ofifo_in_valid = zero_push || (d2_valid_q && d2_beat_end_q);

  always_comb begin
    automatic cplx16_t [BEAT_ENTRIES-1:0] entries = beat_q;
    for (int unsigned e = 0; e < CHUNK; e++) begin
      entries[32'(d2_slot_q)*CHUNK+e] = d2_out_q[e];
    end
    if (zero_push) begin
      beat_in.last = (zero_beats_q == BEAT_CNT_W'(1));
      beat_in.data = '0;
    end else begin
      beat_in.last = d2_sub_last_q;
      beat_in.data = entries;
    end
  end

  bzf_fifo #(
    .WIDTH ($bits(beat_t)),
    .DEPTH (OFIFO_DEPTH)
  ) u_ofifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (ofifo_in_valid),
    .in_ready_o  (ofifo_in_ready),
    .in_data_i   (beat_in),
    .out_valid_o (w_valid_o),
    .out_ready_i (w_ready_i),
    .out_data_o  (ofifo_out),
    // verilator lint_off PINCONNECTEMPTY
    .count_o     ()  // occupancy is not needed here
    // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    w_o      = '0;
    w_o.sb   = sb_q;
    w_o.last = ofifo_out.last;
    w_o.info = info_q;
    w_o.data = ofifo_out.data;
  end

  assign sub_end = w_valid_o && w_ready_i && ofifo_out.last;
  assign done_valid_o = done_pulse_q;
  assign done_o = sb_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_prod_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT_HANDSHAKE(a_prod_rcp, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT_HANDSHAKE(a_prod_aux, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT_HANDSHAKE(a_prod_hrd, hrd_req_o, hrd_gnt_i, hrd_addr_o)
  `BZF_ASSERT_HANDSHAKE(a_prod_w, w_valid_o, w_ready_i, w_o)
  `BZF_ASSERT(a_prod_req_with_space, pass_req_o |-> wr_space_i)
  `BZF_ASSERT(a_prod_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_prod_hfifo_no_drop, hrd_rvalid_i |-> hfifo_in_ready)
  `BZF_ASSERT(a_prod_lane_order, capture |-> lane_i.tag == {3'(cap_seg_q), 5'(cap_col_q)})
  `BZF_ASSERT(a_prod_target_first, rcp_resp_valid_i && rcp_resp_i.tag != TARGET_TAG |->
                                   !target_pending_q && !sqrt_stage_q)
  `BZF_ASSERT(a_prod_one_aux_read, aux_rvalid_i |-> x_wait_q)
  `BZF_ASSERT_KNOWN(a_prod_valid_known, {p_ready_o, pass_req_o, issue_valid_o, lane_ready_o,
                                         hrd_req_o, aux_req_o, rcp_valid_o, w_valid_o,
                                         done_valid_o})
  `BZF_COVER(c_prod_w_stall, w_valid_o && !w_ready_i)
  `BZF_COVER(c_prod_bank_full, lane_valid_i && !lane_ready_o)

endmodule
