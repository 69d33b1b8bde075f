// Weight product W = H^H X on the MAC array with per-layer power normalization.
module bzf_prod
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input job_table_t jobs_i,

  // dispatch from sched
  input  logic     p_valid_i,
  output logic     p_ready_o,
  input  p_start_t p_i,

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
  output logic       hrd_req_o,
  output hrow_addr_t hrd_addr_o,
  input  logic       hrd_gnt_i,
  input  logic       hrd_rvalid_i,
  input  hrow_t      hrd_rdata_i,

  // X columns
  output logic     aux_req_o,
  output aux_req_t aux_o,
  input  logic     aux_gnt_i,
  input  logic     aux_rvalid_i,
  input  krow_t    aux_rdata_i,

  // column and target reciprocal square roots
  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  // W beats to wr
  input  logic    wr_space_i,
  output logic    w_valid_o,
  input  logic    w_ready_i,
  output w_beat_t w_o,

  output logic done_valid_o,
  output sb_t  done_o
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned L = NUM_LANE;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned COL_CNT_W = $clog2(K + 1);
  localparam int unsigned NBANK = 4;  // column banks in bzf_prod_col
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned BEAT_CNT_W = $clog2(SUB_BEATS + 1);
  localparam int unsigned SH_W = 13;
  localparam int unsigned PART_W = RECIP_W / 3;  // mantissa parts of the split multiplies
  localparam int unsigned TARGET_PROD_W = 16 + RECIP_W;
  localparam int unsigned HFIFO_DEPTH = 3;
  localparam int unsigned OFIFO_DEPTH = 4;
  localparam int unsigned SQRT_STAGES = 5;
  localparam tag_t TARGET_TAG = 8'h80;

  localparam int unsigned TMAX_GROUPS = K / 4;

  typedef logic signed [SH_W-1:0] shift_t;

  typedef struct packed {
    logic              last;
    logic [AXI_DW-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_ZERO
  } prod_state_e;

  `BZF_ASSERT_INIT(a_prod_cols_fit, K <= 32 && (K % 4) == 0 && TMAX_GROUPS <= 4)

  // HELPERS
  function automatic logic [6:0] bit_length(logic [ACC_W-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < ACC_W; b++) begin
      if (value[b]) begin
        bit_length = 7'(b + 1);
      end
    end
  endfunction

  function automatic tshift_t max_of_four(tshift_t first, tshift_t second, tshift_t third,
                                          tshift_t fourth);
    tshift_t left;
    tshift_t right;
    left  = (second > first) ? second : first;
    right = (fourth > third) ? fourth : third;
    return (right > left) ? right : left;
  endfunction

  // Smallest e with mant * 2^exp <= 2^(2e).
  function automatic exp_t output_exponent(logic [15:0] mant, exp_t exp);
    logic signed [9:0] total;
    logic signed [9:0] half;
    if (mant == '0) begin
      return exp_t'(-128);
    end
    total = 10'(exp) + 10'(bit_length(ACC_W'(mant - 16'd1)));
    half  = (total + 10'sd1) >>> 1;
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
  prod_state_e        state_q;
  sb_t                sb_q;
  rec_info_t          info_q;
  tvec_t              tshift_q;
  tshift_t            tmax_q;
  logic        [15:0] target_mant_q;
  exp_t               target_exp_q;
  logic               accept;
  logic               start_q;  // cycle after the accept
  logic               group_q;  // t_max group maxima are valid
  logic               context_ready_q;
  logic               sub_end;
  logic        [15:0] job_target_mant;
  exp_t               job_target_exp;
  tshift_t            tmax_group_q                             [TMAX_GROUPS];

  assign p_ready_o = live_q && (state_q == ST_IDLE);
  assign accept = p_valid_i && p_ready_o;
  assign job_target_mant = jobs_i[p_i.sb.car][p_i.sb.jslot].target_mant;
  assign job_target_exp = jobs_i[p_i.sb.car][p_i.sb.jslot].target_exp;

  // t_max and e_out are formed from the registered inputs in the two cycles after the
  // accept. The pass is requested only after that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      sb_q            <= '0;
      info_q          <= '0;
      tshift_q        <= '0;
      tmax_q          <= '0;
      target_mant_q   <= '0;
      target_exp_q    <= '0;
      start_q         <= 1'b0;
      group_q         <= 1'b0;
      context_ready_q <= 1'b0;
    end else begin
      start_q <= accept;
      group_q <= start_q;
      if (accept) begin
        context_ready_q <= 1'b0;
      end else if (group_q) begin
        context_ready_q <= 1'b1;
      end
      if (accept) begin
        state_q       <= p_i.zero ? ST_ZERO : ST_RUN;
        sb_q          <= p_i.sb;
        tshift_q      <= p_i.tshift;
        target_mant_q <= job_target_mant;
        target_exp_q  <= job_target_exp;
        info_q        <= p_i.info;
        info_q.result <= p_i.zero ? RES_SINGULAR : RES_WEIGHTS;
        info_q.cause  <= CAUSE_NONE;
      end else if (sub_end) begin
        state_q <= ST_IDLE;
      end
      if (start_q) begin
        info_q.e_out <= output_exponent(target_mant_q, target_exp_q);
      end
      if (group_q) begin
        tmax_q <= max_of_four(
            tmax_group_q[0],
            tmax_group_q[1%TMAX_GROUPS],
            tmax_group_q[2%TMAX_GROUPS],
            tmax_group_q[3%TMAX_GROUPS]
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_q) begin
      for (int unsigned group = 0; group < TMAX_GROUPS; group++) begin
        tmax_group_q[group] <= max_of_four(tshift_q[4*group], tshift_q[4*group+1],
                                           tshift_q[4*group+2], tshift_q[4*group+3]);
      end
    end
  end

  // X COLUMN PREFETCH, two column registers
  krow_t                 xcol_q                              [2];
  logic  [          1:0] xcol_valid_q;
  logic  [COL_CNT_W-1:0] x_next_q;
  logic                  x_wait_q;
  logic                  x_wait_slot_q;
  logic                  col_used;  // last issue of a column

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
  logic                          pass_active_q;
  logic                          pass_started_q;
  logic                          done_pulse_q;
  logic       [     LAYER_W-1:0] iss_row_q;
  logic       [       SEG_W-1:0] iss_seg_q;
  logic       [     LAYER_W-1:0] iss_col_q;
  logic                          stage_ready;
  logic                          load;
  logic                          issue_fire;
  logic                          issue_final;
  logic                          hfifo_valid;
  logic       [L*ENTRY_BITS-1:0] hfifo_data;
  cplx16_t    [           L-1:0] hseg;
  arr_issue_t                    issue_d;
  arr_issue_t                    issue_q;
  logic                          issue_valid_q;
  logic                          issue_done_q;  // final operand set of the pass

  // Operand sets go through one register ahead of the port, which loads whenever it is
  // empty or being taken, so the issue rate stays one a cycle.
  assign pass_age_o = sb_q.age;
  assign pass_req_o = (state_q == ST_RUN) && context_ready_q && !pass_started_q && xcol_valid_q[0] &&
                      wr_space_i;
  assign stage_ready = !issue_valid_q || issue_ready_i;
  assign load = pass_active_q && pass_gnt_i && hfifo_valid && xcol_valid_q[iss_col_q[0]] &&
                stage_ready;
  assign issue_final = (iss_col_q == LAYER_W'(K - 1)) && (iss_seg_q == SEG_W'(SEGS - 1)) &&
                       (iss_row_q == LAYER_W'(K - 1));
  assign col_used = load && (iss_seg_q == SEG_W'(SEGS - 1)) && (iss_row_q == LAYER_W'(K - 1));
  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign issue_fire = issue_valid_q && issue_ready_i;
  assign pass_done_o = issue_fire && issue_done_q;
  assign hseg = hfifo_data;

  // lane l multiplies conj(H[i][seg*L + l]) by X[i][k]
  always_comb begin
    issue_d = '0;
    issue_d.mode = ARR_LANE;
    issue_d.first = (iss_row_q == '0);
    issue_d.last = (iss_row_q == LAYER_W'(K - 1));
    issue_d.shift = SHIFT_W'(tmax_q - tshift_q[iss_row_q]);
    issue_d.tag = {3'(iss_seg_q), 5'(iss_col_q)};
    for (int unsigned l = 0; l < L; l++) begin
      issue_d.a[l].re = MANT_W'(hseg[l].re);
      issue_d.a[l].im = -MANT_W'(hseg[l].im);
      issue_d.b[l] = xcol_q[iss_col_q[0]][iss_row_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= 1'b0;
    end else if (load) begin
      issue_valid_q <= 1'b1;
      issue_done_q  <= issue_final;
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
      if (load) begin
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
  logic [   $clog2(P_CYCLES+1)-1:0] rd_left_q;
  logic [              LAYER_W-1:0] rd_row_q;
  logic [                SEG_W-1:0] rd_seg_q;
  logic                             rd_inflight_q;
  logic [                SEG_W-1:0] rd_inflight_seg_q;
  logic [$clog2(HFIFO_DEPTH+1)-1:0] hfifo_count;
  logic [         L*ENTRY_BITS-1:0] hfifo_in;
  logic                             hfifo_in_ready;
  logic [             ROW_BITS-1:0] hrow_flat;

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
      .WIDTH(L * ENTRY_BITS),
      .DEPTH(HFIFO_DEPTH)
  ) u_hfifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (hrd_rvalid_i),
    .in_ready_o (hfifo_in_ready),
    .in_data_i  (hfifo_in),
    .out_valid_o(hfifo_valid),
    .out_ready_i(load),
    .out_data_o (hfifo_data),
    .count_o    (hfifo_count)
  );

  // COLUMNS
  logic                          col_pow_valid;
  logic                          col_pow_ready;
  logic        [    RECIP_W-1:0] col_pow_mant;
  logic signed [RECIP_EXP_W-1:0] col_pow_exp;
  logic        [     BANK_W-1:0] col_pow_bank;
  logic                          scale_valid_q;
  logic        [     BANK_W-1:0] scale_bank_q;
  logic                          scale_zero_q;
  logic        [    RECIP_W-1:0] scale_mant_q;
  shift_t                        scale_exp_q;
  logic                          col_beat_valid;
  logic                          col_beat_ready;
  logic                          col_beat_last;
  logic        [     AXI_DW-1:0] col_beat_data;

  bzf_prod_col #(
      .NBANK(NBANK),
      .SH_W (SH_W)
  ) u_col (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (accept),
    .run_i        (live_q && (state_q == ST_RUN)),
    .lane_valid_i (lane_valid_i),
    .lane_ready_o (lane_ready_o),
    .lane_i       (lane_i),
    .pow_valid_o  (col_pow_valid),
    .pow_ready_i  (col_pow_ready),
    .pow_mant_o   (col_pow_mant),
    .pow_exp_o    (col_pow_exp),
    .pow_bank_o   (col_pow_bank),
    .scale_valid_i(scale_valid_q),
    .scale_bank_i (scale_bank_q),
    .scale_zero_i (scale_zero_q),
    .scale_mant_i (scale_mant_q),
    .scale_exp_i  (scale_exp_q),
    .beat_valid_o (col_beat_valid),
    .beat_ready_i (col_beat_ready),
    .beat_last_o  (col_beat_last),
    .beat_data_o  (col_beat_data)
  );

  // RECIPROCAL SQUARE ROOTS, the target first
  logic target_pending_q;
  logic sqrt_ready_q;  // sqrt(P) is formed for this subband

  assign rcp_valid_o   = target_pending_q || (col_pow_valid && sqrt_ready_q);
  assign col_pow_ready = rcp_ready_i && !target_pending_q && sqrt_ready_q;

  always_comb begin
    rcp_o = '0;
    rcp_o.op = RCP_RSQRT;
    if (target_pending_q) begin
      rcp_o.mant = (RECIP_W + 1)'(target_mant_q);
      rcp_o.exp  = RECIP_EXP_W'(target_exp_q);
      rcp_o.tag  = TARGET_TAG;
    end else begin
      rcp_o.mant = (RECIP_W + 1)'(col_pow_mant);
      rcp_o.exp  = col_pow_exp;
      rcp_o.tag  = tag_t'(col_pow_bank);
    end
  end

  // sqrt(P) = P / sqrt(P), kept as an 18-bit mantissa. The response is registered,
  // multiplied as three partial products, summed and normalized in two stages.
  logic        [  SQRT_STAGES-1:0] sqrt_stage_q;
  logic        [      RECIP_W-1:0] target_resp_mant_q;
  shift_t                          target_resp_exp_q;
  logic                            target_resp_err_q;
  logic        [TARGET_PROD_W-1:0] sqrt_part_q        [3];
  logic        [TARGET_PROD_W-1:0] sqrt_prod_q;
  logic signed [         SH_W-1:0] sqrt_exp_q;
  logic signed [         SH_W-1:0] sqrt_exp_sum_q;
  logic        [              6:0] sqrt_drop_q;
  logic        [TARGET_PROD_W-1:0] sqrt_norm_q;
  logic signed [         SH_W-1:0] sqrt_norm_exp_q;
  logic        [      RECIP_W-1:0] sqrt_mant_q;
  logic signed [         SH_W-1:0] sqrt_shift_q;
  logic                            sqrt_zero_q;
  logic                            sqrt_zero_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_pending_q   <= 1'b0;
      sqrt_ready_q       <= 1'b0;
      sqrt_stage_q       <= '0;
      target_resp_mant_q <= '0;
      target_resp_exp_q  <= '0;
      target_resp_err_q  <= 1'b0;
      for (int unsigned part = 0; part < 3; part++) begin
        sqrt_part_q[part] <= '0;
      end
      sqrt_prod_q      <= '0;
      sqrt_exp_q       <= '0;
      sqrt_exp_sum_q   <= '0;
      sqrt_drop_q      <= '0;
      sqrt_norm_q      <= '0;
      sqrt_norm_exp_q  <= '0;
      sqrt_mant_q      <= '0;
      sqrt_shift_q     <= '0;
      sqrt_zero_q      <= 1'b0;
      sqrt_zero_resp_q <= 1'b0;
    end else begin
      if (accept && !p_i.zero) begin
        target_pending_q <= 1'b1;
      end else if (target_pending_q && rcp_ready_i) begin
        target_pending_q <= 1'b0;
      end
      sqrt_stage_q <= {
        sqrt_stage_q[SQRT_STAGES-2:0], rcp_resp_valid_i && rcp_resp_i.tag == TARGET_TAG
      };
      if (accept) begin
        sqrt_ready_q <= 1'b0;
      end else if (sqrt_stage_q[SQRT_STAGES-1]) begin
        sqrt_ready_q <= 1'b1;
      end

      if (rcp_resp_valid_i && rcp_resp_i.tag == TARGET_TAG) begin
        target_resp_mant_q <= rcp_resp_i.mant;
        target_resp_exp_q  <= SH_W'(rcp_resp_i.exp);
        target_resp_err_q  <= rcp_resp_i.err;
      end
      if (sqrt_stage_q[0]) begin
        for (int unsigned part = 0; part < 3; part++) begin
          sqrt_part_q[part] <= target_mant_q * target_resp_mant_q[PART_W*part+:PART_W];
        end
        sqrt_exp_sum_q   <= SH_W'(target_exp_q) + target_resp_exp_q;
        sqrt_zero_resp_q <= target_resp_err_q;
      end
      if (sqrt_stage_q[1]) begin
        sqrt_prod_q <= sqrt_part_q[0] + (sqrt_part_q[1] << PART_W) + (sqrt_part_q[2] << (2 * PART_W));
        sqrt_exp_q <= sqrt_exp_sum_q;
        sqrt_zero_q <= sqrt_zero_resp_q;
      end
      if (sqrt_stage_q[2]) begin
        sqrt_drop_q     <= bit_length(ACC_W'(sqrt_prod_q)) - 7'(RECIP_W);
        sqrt_norm_q     <= sqrt_prod_q;
        sqrt_norm_exp_q <= sqrt_exp_q + SH_W'(RECIP_W) + SH_W'(IN_W - 1) - SH_W'(info_q.e_out);
      end
      if (sqrt_stage_q[3]) begin
        sqrt_mant_q  <= RECIP_W'(sqrt_norm_q >> sqrt_drop_q);
        sqrt_shift_q <= sqrt_norm_exp_q + SH_W'(sqrt_drop_q);
      end
    end
  end

  // column scale = sqrt(P) / sqrt(power) * 2^(15 - e_out), in three stages like sqrt(P)
  logic                   col_resp_valid_q;
  logic   [   BANK_W-1:0] col_resp_bank_q;
  logic   [  RECIP_W-1:0] col_resp_mant_q;
  shift_t                 col_resp_exp_q;
  logic                   col_resp_err_q;
  logic                   col_pp_valid_q;
  logic   [   BANK_W-1:0] col_pp_bank_q;
  logic   [2*RECIP_W-1:0] col_part_q       [3];
  shift_t                 col_pp_exp_q;
  logic                   col_pp_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_resp_valid_q <= 1'b0;
      col_pp_valid_q   <= 1'b0;
      scale_valid_q    <= 1'b0;
    end else begin
      col_resp_valid_q <= rcp_resp_valid_i && rcp_resp_i.tag != TARGET_TAG;
      col_pp_valid_q   <= col_resp_valid_q;
      scale_valid_q    <= col_pp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rcp_resp_valid_i && rcp_resp_i.tag != TARGET_TAG) begin
      col_resp_bank_q <= rcp_resp_i.tag[BANK_W-1:0];
      col_resp_mant_q <= rcp_resp_i.mant;
      col_resp_exp_q  <= SH_W'(rcp_resp_i.exp);
      col_resp_err_q  <= rcp_resp_i.err;
    end
    if (col_resp_valid_q) begin
      col_pp_bank_q <= col_resp_bank_q;
      for (int unsigned part = 0; part < 3; part++) begin
        col_part_q[part] <= col_resp_mant_q * sqrt_mant_q[PART_W*part+:PART_W];
      end
      col_pp_exp_q  <= col_resp_exp_q + sqrt_shift_q;
      col_pp_zero_q <= col_resp_err_q || sqrt_zero_q;
    end
    if (col_pp_valid_q) begin
      automatic
      logic [2*RECIP_W-1:0]
      product = col_part_q[0] + (col_part_q[1] << PART_W) + (col_part_q[2] << (2 * PART_W));
      scale_bank_q <= col_pp_bank_q;
      scale_zero_q <= col_pp_zero_q;
      scale_mant_q <= RECIP_W'(product >> RECIP_W);
      scale_exp_q  <= col_pp_exp_q;
    end
  end

  // OUTPUT BEATS
  logic                   zero_push;
  logic  [BEAT_CNT_W-1:0] zero_beats_q;
  logic                   ofifo_in_valid;
  logic                   ofifo_in_ready;
  beat_t                  beat_in;
  beat_t                  ofifo_out;

  assign zero_push = (state_q == ST_ZERO) && (zero_beats_q != '0);
  assign ofifo_in_valid = zero_push || col_beat_valid;
  assign col_beat_ready = ofifo_in_ready && !zero_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_beats_q <= '0;
    end else if (accept) begin
      zero_beats_q <= p_i.zero ? BEAT_CNT_W'(SUB_BEATS) : '0;
    end else if (zero_push && ofifo_in_ready) begin
      zero_beats_q <= zero_beats_q - 1'b1;
    end
  end

  always_comb begin
    if (zero_push) begin
      beat_in.last = (zero_beats_q == BEAT_CNT_W'(1));
      beat_in.data = '0;
    end else begin
      beat_in.last = col_beat_last;
      beat_in.data = col_beat_data;
    end
  end

  bzf_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OFIFO_DEPTH)
  ) u_ofifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ofifo_in_valid),
    .in_ready_o (ofifo_in_ready),
    .in_data_i  (beat_in),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (ofifo_out),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()                 // occupancy is not needed here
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
  `BZF_ASSERT(
      a_prod_target_first,
      rcp_resp_valid_i && rcp_resp_i.tag != TARGET_TAG |-> !target_pending_q && sqrt_ready_q)
  `BZF_ASSERT(a_prod_one_aux_read, aux_rvalid_i |-> x_wait_q)
  `BZF_ASSERT(a_prod_zero_no_beats, zero_push |-> !col_beat_valid)
  `BZF_ASSERT_KNOWN(a_prod_valid_known, {p_ready_o, pass_req_o, issue_valid_o, lane_ready_o,
                                         hrd_req_o, aux_req_o, rcp_valid_o, w_valid_o, done_valid_o
                    })
  `BZF_COVER(c_prod_w_stall, w_valid_o && !w_ready_i)

endmodule
