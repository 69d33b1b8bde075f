// Column banks of the weight product: lane capture, column power, scaling and drain into beats.
module bzf_prod_col
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned NBANK = 4,  // arriving, summing, waiting for 1/sqrt, draining
  parameter int unsigned SH_W  = 13
) (
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,  // a subband was accepted
  input logic run_i,

  // lane results
  input  logic          lane_valid_i,
  output logic          lane_ready_o,
  input  arr_lane_res_t lane_i,

  // column power requests
  output logic                            pow_valid_o,
  input  logic                            pow_ready_i,
  output logic        [      RECIP_W-1:0] pow_mant_o,
  output logic signed [  RECIP_EXP_W-1:0] pow_exp_o,
  output logic        [$clog2(NBANK)-1:0] pow_bank_o,

  // column scales
  input logic                            scale_valid_i,
  input logic        [$clog2(NBANK)-1:0] scale_bank_i,
  input logic                            scale_zero_i,
  input logic        [      RECIP_W-1:0] scale_mant_i,
  input logic signed [         SH_W-1:0] scale_exp_i,

  // W beats
  output logic              beat_valid_o,
  input  logic              beat_ready_i,
  output logic              beat_last_o,
  output logic [AXI_DW-1:0] beat_data_o
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned L = NUM_LANE;
  localparam int unsigned M = NUM_ANT;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned COL_CNT_W = $clog2(K + 1);
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned CHUNK = 4;  // entries summed or drained per cycle
  localparam int unsigned CHUNKS = M / CHUNK;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned SEG_CHUNKS = L / CHUNK;
  localparam int unsigned BEAT_ENTRIES = AXI_DW / ENTRY_BITS;
  localparam int unsigned BEAT_CHUNKS = BEAT_ENTRIES / CHUNK;
  localparam int unsigned SLOT_W = (BEAT_CHUNKS > 1) ? $clog2(BEAT_CHUNKS) : 1;
  localparam int unsigned MW = 20;  // stored lane sum mantissa
  localparam int unsigned ESEG_W = $clog2(ACC_W + 1);
  localparam int unsigned SQ_W = 2 * MW + 2;
  localparam int unsigned PW_W = SQ_W + $clog2(SEG_CHUNKS) + 1;
  localparam int unsigned PROD_W = MW + RECIP_W + 1;
  localparam int unsigned LO_W = RECIP_W / 2;  // low part of the split scale multiply
  localparam int unsigned HI_W = RECIP_W - LO_W;
  localparam int unsigned AMT_W = $clog2(PROD_W);
  localparam int unsigned DRAIN_STAGES = 5;
  localparam int unsigned POW_STAGES = 6;  // read, partial squares, squares, pairs, quads, sum
  localparam int unsigned HALF_W = MW / 2;  // low part of a squared entry

  typedef logic signed [SH_W-1:0] shift_t;
  typedef logic [ESEG_W-1:0] eseg_t;

  typedef struct packed {
    logic signed [MW-1:0] im;
    logic signed [MW-1:0] re;
  } cplxm_t;

  typedef struct packed {
    logic               zero;  // column scale is zero
    logic [RECIP_W-1:0] mant;
    shift_t             exp;
  } scale_t;

  typedef struct packed {
    logic [RECIP_W-1:0]            mant;
    logic signed [RECIP_EXP_W-1:0] exp;
    logic [BANK_W-1:0]             bank;
  } col_req_t;

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [SEG_W-1:0]  seg;
    logic [BANK_W-1:0] bank;
  } pow_meta_t;

  typedef struct packed {
    logic              valid;
    logic              beat_end;
    logic              sub_last;
    logic [SLOT_W-1:0] slot;
    logic              zero;
  } drain_meta_t;

  `BZF_ASSERT_INIT(a_col_chunks_fit,
                   (L % CHUNK) == 0 && (BEAT_ENTRIES % CHUNK) == 0 && K <= 32 && CHUNK == 4)

  // HELPERS
  function automatic logic [6:0] bit_length(logic [ACC_W-1:0] value);
    bit_length = '0;
    for (int unsigned b = 0; b < ACC_W; b++) begin
      if (value[b]) begin
        bit_length = 7'(b + 1);
      end
    end
  endfunction


  // Rounding to nearest, ties away from zero, saturated to 16 bits. The bias for the
  // shift was added in the previous stage.
  function automatic logic signed [IN_W-1:0] round_out(logic signed [PROD_W:0] biased,
                                                       logic nonzero, logic neg, logic big,
                                                       logic low, logic [AMT_W-1:0] amount);
    logic signed [PROD_W:0] shifted;
    logic signed [PROD_W:0] limit;
    limit = (PROD_W + 1)'((1 << (IN_W - 1)) - 1);
    if (big) begin
      return '0;
    end
    if (low) begin
      shifted = !nonzero ? '0 : neg ? -limit : limit;
    end else begin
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

  // COLUMN BANKS
  cplxm_t                 bank_q                                [NBANK] [   M];
  eseg_t                  eseg_q                                [NBANK] [SEGS];
  scale_t                 scale_q                               [NBANK];
  logic   [    NBANK-1:0] scale_valid_q;
  logic   [COL_CNT_W-1:0] cap_col_q;  // columns fully captured
  logic   [    SEG_W-1:0] cap_seg_q;
  logic   [COL_CNT_W-1:0] drain_col_q;  // columns fully drained
  logic                   cap_or_valid_q;
  logic                   cap_armed_q;
  logic   [    ACC_W-1:0] cap_or_q;
  eseg_t                  cap_eseg_q;
  logic   [   BANK_W-1:0] cap_bank;
  logic                   cap_room;
  logic                   capture;
  logic   [    ACC_W-1:0] lane_or;
  logic   [          6:0] cap_length;

  // A result is taken in three cycles while the array holds it: the OR of the sums is
  // registered, then the segment exponent, and the shifted sums are written last.
  assign cap_bank = cap_col_q[BANK_W-1:0];
  assign cap_room = run_i && (32'(cap_col_q) - 32'(drain_col_q) < NBANK);
  assign lane_ready_o = cap_armed_q;
  assign capture = lane_valid_i && cap_armed_q;

  // The OR of all magnitudes (one's complement for negatives) has the bit length
  // of the largest entry, so the segment exponent needs no compare tree.
  always_comb begin
    lane_or = '0;
    for (int unsigned l = 0; l < L; l++) begin
      lane_or |= lane_i.sums[l].re[ACC_W-1] ? ~lane_i.sums[l].re : lane_i.sums[l].re;
      lane_or |= lane_i.sums[l].im[ACC_W-1] ? ~lane_i.sums[l].im : lane_i.sums[l].im;
    end
  end

  assign cap_length = bit_length(cap_or_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_or_valid_q <= 1'b0;
      cap_armed_q    <= 1'b0;
      cap_or_q       <= '0;
      cap_eseg_q     <= '0;
    end else if (start_i || capture) begin
      cap_or_valid_q <= 1'b0;
      cap_armed_q    <= 1'b0;
    end else if (cap_or_valid_q) begin
      cap_or_valid_q <= 1'b0;
      cap_armed_q    <= 1'b1;
      cap_eseg_q     <= (cap_length > 7'(MW - 1)) ? eseg_t'(cap_length - 7'(MW - 1)) : '0;
    end else if (lane_valid_i && cap_room && !cap_armed_q) begin
      cap_or_valid_q <= 1'b1;
      cap_or_q       <= lane_or;
    end
  end

  // Floor is used here. It costs at most 2^-19 of the segment maximum.
  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int unsigned l = 0; l < L; l++) begin
        bank_q[cap_bank][32'(cap_seg_q)*L+l].re <= MW'(lane_i.sums[l].re >>> cap_eseg_q);
        bank_q[cap_bank][32'(cap_seg_q)*L+l].im <= MW'(lane_i.sums[l].im >>> cap_eseg_q);
      end
      eseg_q[cap_bank][cap_seg_q] <= cap_eseg_q;
    end
  end

  // POWER, CHUNK entries a cycle
  logic        [COL_CNT_W-1:0] pow_col_q;
  logic        [  CHUNK_W-1:0] pow_chunk_q;
  logic                        pow_go;
  logic                        p_adv;
  pow_meta_t                   pmeta_q       [POW_STAGES];
  pow_meta_t                   pow_meta;
  pow_meta_t                   sq_meta;
  cplxm_t                      p0_entry_q    [     CHUNK];
  logic signed [  MW+HALF_W:0] p1_lo_q       [     CHUNK] [2];
  logic signed [MW+HALF_W-1:0] p1_hi_q       [     CHUNK] [2];
  logic        [     SQ_W-1:0] p2_square_q   [     CHUNK] [2];
  logic        [     SQ_W+1:0] pair_sum_q    [     CHUNK];
  logic        [     SQ_W+1:0] quad_sum_q    [         2];
  logic        [     SQ_W+1:0] sq_sum_q;
  logic        [     PW_W-1:0] acc_q         [      SEGS];
  logic                        p2_valid_q;
  logic        [   BANK_W-1:0] p2_bank_q;
  logic        [       PW_W:0] p2_power;
  eseg_t                       p2_ecol;
  logic                        p3_valid_q;
  logic        [   BANK_W-1:0] p3_bank_q;
  logic        [       PW_W:0] p3_power_q;
  eseg_t                       p3_ecol_q;
  logic                        p4_valid_q;
  logic        [       PW_W:0] p4_power_q;
  logic        [          6:0] p4_drop_q;
  eseg_t                       p4_ecol_q;
  logic        [   BANK_W-1:0] p4_bank_q;
  logic                        p5_valid_q;
  col_req_t                    p5_req_q;
  logic                        creq_in_ready;
  col_req_t                    creq;

  assign p_adv   = !(p5_valid_q && !creq_in_ready);
  assign pow_go  = p_adv && (pow_col_q < cap_col_q);
  assign sq_meta = pmeta_q[POW_STAGES-1];

  always_comb begin
    pow_meta       = '0;
    pow_meta.valid = pow_go;
    pow_meta.first = pow_chunk_q == '0;
    pow_meta.last  = pow_chunk_q == CHUNK_W'(CHUNKS - 1);
    pow_meta.seg   = SEG_W'(32'(pow_chunk_q) >> $clog2(SEG_CHUNKS));
    pow_meta.bank  = pow_col_q[BANK_W-1:0];
  end

  // Both segments are aligned to the larger exponent.
  always_comb begin
    p2_ecol  = eseg_q[p2_bank_q][0];
    p2_power = '0;
    for (int unsigned s = 1; s < SEGS; s++) begin
      if (eseg_q[p2_bank_q][s] > p2_ecol) begin
        p2_ecol = eseg_q[p2_bank_q][s];
      end
    end
    for (int unsigned s = 0; s < SEGS; s++) begin
      p2_power += (PW_W + 1)'(acc_q[s] >> (2 * (p2_ecol - eseg_q[p2_bank_q][s])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_col_q   <= '0;
      pow_chunk_q <= '0;
      for (int unsigned stage = 0; stage < POW_STAGES; stage++) begin
        pmeta_q[stage] <= '0;
      end
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
      for (int unsigned s = 0; s < SEGS; s++) begin
        acc_q[s] <= '0;
      end
    end else begin
      if (start_i) begin
        pow_col_q   <= '0;
        pow_chunk_q <= '0;
      end else if (pow_go) begin
        pow_chunk_q <= (pow_chunk_q == CHUNK_W'(CHUNKS - 1)) ? '0 : pow_chunk_q + CHUNK_W'(1);
        if (pow_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          pow_col_q <= pow_col_q + COL_CNT_W'(1);
        end
      end
      if (p_adv) begin
        pmeta_q[0] <= pow_meta;
        for (int unsigned stage = 1; stage < POW_STAGES; stage++) begin
          pmeta_q[stage] <= pmeta_q[stage-1];
        end
        p2_valid_q <= sq_meta.valid && sq_meta.last;
        p3_valid_q <= p2_valid_q;
        p4_valid_q <= p3_valid_q;
        p5_valid_q <= p4_valid_q;
        if (sq_meta.valid) begin
          for (int unsigned s = 0; s < SEGS; s++) begin
            if (sq_meta.first) begin
              acc_q[s] <= (s == 32'(sq_meta.seg)) ? PW_W'(sq_sum_q) : '0;
            end else if (s == 32'(sq_meta.seg)) begin
              acc_q[s] <= acc_q[s] + PW_W'(sq_sum_q);
            end
          end
        end
      end
    end
  end

  // An entry is squared as x * x_low + (x * x_high << 10), the two partial products in
  // one stage and their sum in the next. The eight squares are then summed as a tree.
  always_ff @(posedge clk_i) begin
    if (p_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        p0_entry_q[e] <= bank_q[pow_col_q[BANK_W-1:0]][32'(pow_chunk_q)*CHUNK+e];
      end

      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          automatic logic signed [MW-1:0] value = (part == 0) ? p0_entry_q[e].re : p0_entry_q[e].im;
          p1_lo_q[e][part] <= value * $signed({1'b0, value[HALF_W-1:0]});
          p1_hi_q[e][part] <= value * $signed(value[MW-1:HALF_W]);
        end
      end

      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          p2_square_q[e][part] <= SQ_W'(SQ_W'(p1_lo_q[e][part]) + (SQ_W'(p1_hi_q[e][part]) <<< HALF_W));
        end
      end

      for (int unsigned e = 0; e < CHUNK; e++) begin
        pair_sum_q[e] <= (SQ_W + 2)'(p2_square_q[e][0]) + (SQ_W + 2)'(p2_square_q[e][1]);
      end

      quad_sum_q[0] <= pair_sum_q[0] + pair_sum_q[1];
      quad_sum_q[1] <= pair_sum_q[2] + pair_sum_q[3];

      sq_sum_q <= quad_sum_q[0] + quad_sum_q[1];

      p2_bank_q <= sq_meta.bank;

      p3_bank_q <= p2_bank_q;
      p3_power_q <= p2_power;
      p3_ecol_q <= p2_ecol;
    end
  end

  // The aligned power is cut to RECIP_W bits in two stages after the alignment.
  always_ff @(posedge clk_i) begin
    if (p_adv) begin
      automatic logic [6:0] length = bit_length(ACC_W'(p3_power_q));
      p4_drop_q     <= (length > 7'(RECIP_W)) ? length - 7'(RECIP_W) : '0;
      p4_power_q    <= p3_power_q;
      p4_ecol_q     <= p3_ecol_q;
      p4_bank_q     <= p3_bank_q;

      p5_req_q.mant <= RECIP_W'(p4_power_q >> p4_drop_q);
      p5_req_q.exp  <= RECIP_EXP_W'(p4_drop_q) + RECIP_EXP_W'(2 * p4_ecol_q);
      p5_req_q.bank <= p4_bank_q;
    end
  end

  bzf_fifo #(
      .WIDTH($bits(col_req_t)),
      .DEPTH(2)
  ) u_creq_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (p5_valid_q),
    .in_ready_o (creq_in_ready),
    .in_data_i  (p5_req_q),
    .out_valid_o(pow_valid_o),
    .out_ready_i(pow_ready_i),
    .out_data_o (creq),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()                // occupancy is not needed here
    // verilator lint_on PINCONNECTEMPTY
  );

  assign pow_mant_o = creq.mant;
  assign pow_exp_o  = creq.exp;
  assign pow_bank_o = creq.bank;

  always_ff @(posedge clk_i) begin
    if (scale_valid_i) begin
      scale_q[scale_bank_i].zero <= scale_zero_i;
      scale_q[scale_bank_i].mant <= scale_mant_i;
      scale_q[scale_bank_i].exp  <= scale_exp_i;
    end
  end

  // DRAIN, CHUNK entries a cycle into W beats
  // Stages: read, partial products, product, rounding bias, shift and saturation.
  logic [CHUNK_W-1:0] drain_chunk_q;
  logic [BANK_W-1:0] drain_bank;
  logic drain_go;
  logic d_adv;
  logic [SEG_W-1:0] drain_seg;
  drain_meta_t meta_q[DRAIN_STAGES];
  cplxm_t d1_entry_q[CHUNK];
  logic [RECIP_W-1:0] d1_mant_q;
  shift_t d1_shift_q;
  logic signed [MW+LO_W:0] d2_lo_q[CHUNK][2];
  logic signed [MW+HI_W:0] d2_hi_q[CHUNK][2];
  logic d2_neg_q[CHUNK][2];
  logic d2_big_q;  // shift drops every bit
  logic d2_low_q;  // no right shift, saturate
  logic [AMT_W-1:0] d2_amount_q;
  logic signed [PROD_W-1:0] d3_prod_q[CHUNK][2];
  logic [PROD_W:0] d3_bias_q[CHUNK][2];  // half step less the sign
  logic d3_big_q;
  logic d3_low_q;
  logic [AMT_W-1:0] d3_amount_q;
  logic signed [PROD_W:0] d4_biased_q[CHUNK][2];
  logic d4_nonzero_q[CHUNK][2];
  logic d4_neg_q[CHUNK][2];
  logic d4_big_q;
  logic d4_low_q;
  logic [AMT_W-1:0] d4_amount_q;
  cplx16_t [CHUNK-1:0] d5_out_q;
  cplx16_t [BEAT_ENTRIES-1:0] beat_q;
  drain_meta_t drain_meta;
  drain_meta_t out_meta;

  assign drain_bank = drain_col_q[BANK_W-1:0];
  assign out_meta = meta_q[DRAIN_STAGES-1];
  assign d_adv = !(out_meta.valid && out_meta.beat_end && !beat_ready_i);
  assign drain_go = d_adv && run_i && (drain_col_q < COL_CNT_W'(K)) && scale_valid_q[drain_bank];
  assign drain_seg = SEG_W'(32'(drain_chunk_q) >> $clog2(SEG_CHUNKS));

  always_comb begin
    drain_meta = '0;
    drain_meta.valid = drain_go;
    drain_meta.beat_end = (32'(drain_chunk_q) & (BEAT_CHUNKS - 1)) == BEAT_CHUNKS - 1;
    drain_meta.sub_last = (drain_col_q == COL_CNT_W'(K - 1)) &&
                          (drain_chunk_q == CHUNK_W'(CHUNKS - 1));
    drain_meta.slot = SLOT_W'(32'(drain_chunk_q) & (BEAT_CHUNKS - 1));
    drain_meta.zero = scale_q[drain_bank].zero;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_col_q     <= '0;
      cap_seg_q     <= '0;
      drain_col_q   <= '0;
      drain_chunk_q <= '0;
      scale_valid_q <= '0;
      for (int unsigned d = 0; d < DRAIN_STAGES; d++) begin
        meta_q[d] <= '0;
      end
    end else begin
      if (start_i) begin
        cap_col_q     <= '0;
        cap_seg_q     <= '0;
        drain_col_q   <= '0;
        drain_chunk_q <= '0;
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
        if (scale_valid_i && scale_bank_i == BANK_W'(b)) begin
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
        meta_q[0] <= drain_meta;
        for (int unsigned d = 1; d < DRAIN_STAGES; d++) begin
          meta_q[d] <= meta_q[d-1];
        end
      end
    end
  end

  // The scale multiply is split on the mantissa into two partial products that are
  // added in the next stage, and rounding is split into the bias add and the shift.
  always_ff @(posedge clk_i) begin
    if (d_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        d1_entry_q[e] <= bank_q[drain_bank][32'(drain_chunk_q)*CHUNK+e];
      end
      d1_mant_q  <= scale_q[drain_bank].mant;
      d1_shift_q <= -(scale_q[drain_bank].exp + shift_t'(eseg_q[drain_bank][drain_seg]));

      for (int unsigned e = 0; e < CHUNK; e++) begin
        d2_lo_q[e][0] <= d1_entry_q[e].re * $signed({1'b0, d1_mant_q[LO_W-1:0]});
        d2_lo_q[e][1] <= d1_entry_q[e].im * $signed({1'b0, d1_mant_q[LO_W-1:0]});
        d2_hi_q[e][0] <= d1_entry_q[e].re * $signed({1'b0, d1_mant_q[RECIP_W-1:LO_W]});
        d2_hi_q[e][1] <= d1_entry_q[e].im * $signed({1'b0, d1_mant_q[RECIP_W-1:LO_W]});
      end
      for (int unsigned e = 0; e < CHUNK; e++) begin
        d2_neg_q[e][0] <= d1_entry_q[e].re[MW-1] && (d1_mant_q != '0);
        d2_neg_q[e][1] <= d1_entry_q[e].im[MW-1] && (d1_mant_q != '0);
      end
      d2_big_q    <= d1_shift_q >= $signed(SH_W'(PROD_W));
      d2_low_q    <= (d1_shift_q <= shift_t'(0));
      d2_amount_q <= AMT_W'(d1_shift_q);

      // A product is negative exactly when its entry is negative and the mantissa is not
      // zero, so the rounding constant (half a step, less one when negative) is decoded
      // beside the product add without a borrow chain.
      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          automatic logic neg = d2_neg_q[e][part];
          d3_prod_q[e][part] <= PROD_W'(d2_lo_q[e][part]) + (PROD_W'(d2_hi_q[e][part]) <<< LO_W);
          d3_bias_q[e][part] <= neg ? ~({(PROD_W + 1){1'b1}} << (d2_amount_q - AMT_W'(1))) :
                                      (PROD_W + 1)'(1) << (d2_amount_q - AMT_W'(1));
        end
      end
      d3_big_q    <= d2_big_q;
      d3_low_q    <= d2_low_q;
      d3_amount_q <= d2_amount_q;

      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          d4_biased_q[e][part]  <= (PROD_W + 1)'(d3_prod_q[e][part]) + d3_bias_q[e][part];
          d4_nonzero_q[e][part] <= d3_prod_q[e][part] != '0;
          d4_neg_q[e][part]     <= d3_prod_q[e][part][PROD_W-1];
        end
      end
      d4_big_q    <= d3_big_q;
      d4_low_q    <= d3_low_q;
      d4_amount_q <= d3_amount_q;

      for (int unsigned e = 0; e < CHUNK; e++) begin
        d5_out_q[e].re <= round_out(
            d4_biased_q[e][0], d4_nonzero_q[e][0], d4_neg_q[e][0], d4_big_q, d4_low_q, d4_amount_q
        );
        d5_out_q[e].im <= round_out(
            d4_biased_q[e][1], d4_nonzero_q[e][1], d4_neg_q[e][1], d4_big_q, d4_low_q, d4_amount_q
        );
      end

      if (out_meta.valid) begin
        for (int unsigned e = 0; e < CHUNK; e++) begin
          beat_q[32'(out_meta.slot)*CHUNK+e] <= out_meta.zero ? '0 : d5_out_q[e];
        end
      end
    end
  end

  // OUTPUT BEATS
  always_comb begin
    automatic cplx16_t [BEAT_ENTRIES-1:0] entries = beat_q;
    for (int unsigned e = 0; e < CHUNK; e++) begin
      entries[32'(out_meta.slot)*CHUNK+e] = out_meta.zero ? '0 : d5_out_q[e];
    end
    beat_data_o = entries;
  end

  assign beat_valid_o = out_meta.valid && out_meta.beat_end;
  assign beat_last_o  = out_meta.sub_last;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_col_pow, pow_valid_o, pow_ready_i, {pow_mant_o, pow_exp_o, pow_bank_o})
  `BZF_ASSERT(a_col_lane_order, capture |-> lane_i.tag == {3'(cap_seg_q), 5'(cap_col_q)})
  `BZF_ASSERT(a_col_lane_held, (cap_or_valid_q || cap_armed_q) |-> lane_valid_i)
  `BZF_ASSERT(a_col_scale_free, scale_valid_i |-> !scale_valid_q[scale_bank_i])
  `BZF_COVER(c_col_bank_full, lane_valid_i && !cap_room)

endmodule
