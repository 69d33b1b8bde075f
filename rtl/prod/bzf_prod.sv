// Weight product W = H^H X on the MAC array with per-layer power normalization.
module bzf_prod
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_prod_pkg::*;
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
  // A column bank is held from its capture through the power, its reciprocal square root
  // and its scale to the end of its drain, which spans five column times.
  localparam int unsigned NBANK = 6;
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned BEAT_CNT_W = $clog2(SUB_BEATS + 1);
  localparam int unsigned SH_W = 13;
  localparam int unsigned CHUNK = 4;  // bank entries read per cycle
  localparam int unsigned CHUNK_W = $clog2(NUM_ANT / CHUNK);
  localparam int unsigned ESEG_W = $clog2(ACC_W + 1);
  localparam int unsigned COL_CNT_W = $clog2(K + 1);
  localparam int unsigned OFIFO_DEPTH = 4;
  localparam int unsigned TMAX_GROUPS = K / 4;

  typedef logic signed [SH_W-1:0] shift_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_ZERO
  } prod_state_e;

  `BZF_ASSERT_INIT(a_prod_cols_fit, K <= 32 && (K % 4) == 0 && TMAX_GROUPS <= 4)

  // HELPERS
  function automatic tshift_t max_of_four(tshift_t first, tshift_t second, tshift_t third,
                                          tshift_t fourth);
    tshift_t left;
    tshift_t right;
    left  = (second > first) ? second : first;
    right = (fourth > third) ? fourth : third;
    return (right > left) ? right : left;
  endfunction

  // Smallest e with mant * 2^exp <= 2^(2e), from the bit length of mant - 1.
  function automatic exp_t output_exponent(logic zero, logic [LEN_W-1:0] length, exp_t exp);
    logic signed [9:0] total;
    logic signed [9:0] half;
    if (zero) begin
      return exp_t'(-128);
    end
    total = 10'(exp) + 10'(length);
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
  prod_state_e state_q;
  sb_t sb_q;
  rec_info_t info_q;
  tvec_t tshift_q;
  tshift_t tmax_q;
  logic [15:0] target_mant_q;
  exp_t target_exp_q;
  logic accept;
  logic start_q;  // cycle after the accept
  logic [LEN_W-1:0] target_length_q;  // bit length of the target mantissa less one
  logic target_zero_q;
  logic group_q;  // t_max group maxima are valid
  logic context_ready_q;
  logic sub_end;
  logic [15:0] job_target_mant;
  exp_t job_target_exp;
  tshift_t tmax_group_q[TMAX_GROUPS];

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
      target_length_q <= '0;
      target_zero_q   <= 1'b0;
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
        target_length_q <= bit_length(ACC_W'(target_mant_q - 16'd1));
        target_zero_q   <= (target_mant_q == '0);
      end
      if (group_q) begin
        info_q.e_out <= output_exponent(target_zero_q, target_length_q, target_exp_q);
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

  // OPERAND FEED
  logic done_pulse_q;

  assign pass_age_o = sb_q.age;

  bzf_prod_feed u_feed (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (accept),
    .zero_i         (p_i.zero),
    .run_i          (state_q == ST_RUN),
    .context_ready_i(context_ready_q),
    .car_i          (sb_q.car),
    .ctx_i          (sb_q.ctx),
    .tshift_i       (tshift_q),
    .tmax_i         (tmax_q),
    .wr_space_i     (wr_space_i),
    .pass_req_o     (pass_req_o),
    .pass_gnt_i     (pass_gnt_i),
    .pass_done_o    (pass_done_o),
    .issue_valid_o  (issue_valid_o),
    .issue_ready_i  (issue_ready_i),
    .issue_o        (issue_o),
    .hrd_req_o      (hrd_req_o),
    .hrd_addr_o     (hrd_addr_o),
    .hrd_gnt_i      (hrd_gnt_i),
    .hrd_rvalid_i   (hrd_rvalid_i),
    .hrd_rdata_i    (hrd_rdata_i),
    .aux_req_o      (aux_req_o),
    .aux_o          (aux_o),
    .aux_gnt_i      (aux_gnt_i),
    .aux_rvalid_i   (aux_rvalid_i),
    .aux_rdata_i    (aux_rdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pulse_q <= 1'b0;
    end else begin
      done_pulse_q <= pass_done_o || (accept && p_i.zero);
    end
  end

  // COLUMNS
  logic                                        run;
  logic        [  COL_CNT_W-1:0]               cap_col;
  logic        [     BANK_W-1:0]               pow_rd_bank;
  logic        [    CHUNK_W-1:0]               pow_rd_chunk;
  logic        [      CHUNK-1:0][STORED_W-1:0] pow_entries;
  logic        [     BANK_W-1:0]               eseg_bank;
  logic        [       SEGS-1:0][  ESEG_W-1:0] eseg;
  logic                                        col_pow_valid;
  logic                                        col_pow_ready;
  logic        [    RECIP_W-1:0]               col_pow_mant;
  logic signed [RECIP_EXP_W-1:0]               col_pow_exp;
  logic        [     BANK_W-1:0]               col_pow_bank;
  logic                                        scale_valid;
  logic        [     BANK_W-1:0]               scale_bank;
  logic                                        scale_zero;
  logic        [    RECIP_W-1:0]               scale_mant;
  shift_t                                      scale_exp;
  logic                                        col_beat_valid;
  logic                                        col_beat_ready;
  logic                                        col_beat_last;
  logic        [     AXI_DW-1:0]               col_beat_data;

  assign run = live_q && (state_q == ST_RUN);

  bzf_prod_col #(
      .NBANK(NBANK),
      .SH_W (SH_W),
      .CHUNK(CHUNK)
  ) u_col (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (accept),
    .run_i        (run),
    .lane_valid_i (lane_valid_i),
    .lane_ready_o (lane_ready_o),
    .lane_i       (lane_i),
    .cap_col_o    (cap_col),
    .pow_bank_i   (pow_rd_bank),
    .pow_chunk_i  (pow_rd_chunk),
    .pow_entries_o(pow_entries),
    .eseg_bank_i  (eseg_bank),
    .eseg_o       (eseg),
    .scale_valid_i(scale_valid),
    .scale_bank_i (scale_bank),
    .scale_zero_i (scale_zero),
    .scale_mant_i (scale_mant),
    .scale_exp_i  (scale_exp),
    .beat_valid_o (col_beat_valid),
    .beat_ready_i (col_beat_ready),
    .beat_last_o  (col_beat_last),
    .beat_data_o  (col_beat_data)
  );

  bzf_prod_pow #(
      .NBANK(NBANK),
      .CHUNK(CHUNK)
  ) u_pow (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (accept),
    .cap_col_i   (cap_col),
    .rd_bank_o   (pow_rd_bank),
    .rd_chunk_o  (pow_rd_chunk),
    .rd_entries_i(pow_entries),
    .eseg_bank_o (eseg_bank),
    .eseg_i      (eseg),
    .req_valid_o (col_pow_valid),
    .req_ready_i (col_pow_ready),
    .req_mant_o  (col_pow_mant),
    .req_exp_o   (col_pow_exp),
    .req_bank_o  (col_pow_bank)
  );

  bzf_prod_scale #(
      .NBANK(NBANK),
      .SH_W (SH_W)
  ) u_scale (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (accept && !p_i.zero),
    .new_subband_i   (accept),
    .target_mant_i   (target_mant_q),
    .target_exp_i    (target_exp_q),
    .e_out_i         (info_q.e_out),
    .pow_valid_i     (col_pow_valid),
    .pow_ready_o     (col_pow_ready),
    .pow_mant_i      (col_pow_mant),
    .pow_exp_i       (col_pow_exp),
    .pow_bank_i      (col_pow_bank),
    .rcp_valid_o     (rcp_valid_o),
    .rcp_ready_i     (rcp_ready_i),
    .rcp_o           (rcp_o),
    .rcp_resp_valid_i(rcp_resp_valid_i),
    .rcp_resp_i      (rcp_resp_i),
    .scale_valid_o   (scale_valid),
    .scale_bank_o    (scale_bank),
    .scale_zero_o    (scale_zero),
    .scale_mant_o    (scale_mant),
    .scale_exp_o     (scale_exp)
  );

  // OUTPUT BEATS
  logic                     zero_push;
  logic    [BEAT_CNT_W-1:0] zero_beats_q;
  logic                     ofifo_in_valid;
  logic                     ofifo_in_ready;
  w_beat_t                  beat_in;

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

  // Each beat takes its own sb and info into the FIFO, because e_out settles three cycles
  // after the accept while the first zero beats are already queued. Info is zero but on the
  // last beat.
  always_comb begin
    beat_in.sb = sb_q;
    if (zero_push) begin
      beat_in.last = (zero_beats_q == BEAT_CNT_W'(1));
      beat_in.data = '0;
    end else begin
      beat_in.last = col_beat_last;
      beat_in.data = col_beat_data;
    end
    beat_in.info = beat_in.last ? info_q : '0;
  end

  bzf_fifo #(
      .WIDTH($bits(w_beat_t)),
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
    .out_data_o (w_o),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()                 // occupancy is not needed here
    // verilator lint_on PINCONNECTEMPTY
  );

  assign sub_end = w_valid_o && w_ready_i && w_o.last;
  assign done_valid_o = done_pulse_q;
  assign done_o = sb_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_prod_w, w_valid_o, w_ready_i, w_o)
  // An offer can be withdrawn before it is taken, so only its payload is held.
  `BZF_ASSERT(a_prod_dispatch_stable, (p_valid_i && !p_ready_o) |=> (!p_valid_i || $stable(p_i)))
  `BZF_ASSERT(a_prod_zero_no_beats, zero_push |-> !col_beat_valid)
  `BZF_ASSERT(a_prod_last_info_settled, ofifo_in_valid && beat_in.last |-> context_ready_q)
  `BZF_ASSERT(a_prod_ofifo_ready,
              col_beat_valid && !zero_push && !ofifo_in_ready |=> col_beat_valid)
  `BZF_ASSERT_KNOWN(a_prod_valid_known, {p_ready_o, pass_req_o, issue_valid_o, lane_ready_o,
                                         hrd_req_o, aux_req_o, rcp_valid_o, w_valid_o, done_valid_o
                    })
  `BZF_COVER(c_prod_w_stall, w_valid_o && !w_ready_i)

endmodule
