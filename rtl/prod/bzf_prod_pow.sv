// Column power of the weight product, cut to a reciprocal request per column.
module bzf_prod_pow
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_prod_pkg::*;
#(
  parameter  int unsigned NBANK     = 4,
  parameter  int unsigned CHUNK     = 4,
  localparam int unsigned BANK_W    = $clog2(NBANK),
  localparam int unsigned CHUNKS    = NUM_ANT / CHUNK,
  localparam int unsigned CHUNK_W   = $clog2(CHUNKS),
  localparam int unsigned ESEG_W    = $clog2(ACC_W + 1),
  localparam int unsigned COL_CNT_W = $clog2(NUM_LAYER + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,

  // bank reads
  input  logic [COL_CNT_W-1:0]               cap_col_i,
  output logic [   BANK_W-1:0]               rd_bank_o,
  output logic [  CHUNK_W-1:0]               rd_chunk_o,
  input  logic [    CHUNK-1:0][STORED_W-1:0] rd_entries_i,
  output logic [   BANK_W-1:0]               eseg_bank_o,
  input  logic [     SEGS-1:0][  ESEG_W-1:0] eseg_i,

  // reciprocal square root requests
  output logic                          req_valid_o,
  input  logic                          req_ready_i,
  output logic        [    RECIP_W-1:0] req_mant_o,
  output logic signed [RECIP_EXP_W-1:0] req_exp_o,
  output logic        [     BANK_W-1:0] req_bank_o
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned L = NUM_LANE;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned SEG_CHUNKS = L / CHUNK;
  localparam int unsigned MAG_W = MW - 1;  // rounded sums lie in [-2^(MW-2), 2^(MW-2)]
  localparam int unsigned SQ_W = 2 * MAG_W - 1;
  localparam int unsigned LOW_W = 19;  // low part of the square sums
  localparam int unsigned HIGH_W = SQ_W - LOW_W;
  localparam int unsigned ACC_LOW_W = LOW_W + 3 + $clog2(SEG_CHUNKS);
  localparam int unsigned ACC_HIGH_W = HIGH_W + 3 + $clog2(SEG_CHUNKS);
  localparam int unsigned SUM_W = SQ_W + $clog2(2 * CHUNK);
  localparam int unsigned PW_W = SUM_W + $clog2(SEG_CHUNKS);
  localparam int unsigned FOLD_W = PW_W + SEG_W;
  localparam int unsigned POW_STAGES = 10;  // read, round, magnitude, four to square, pair, quad, sum

  typedef logic [ESEG_W-1:0] eseg_t;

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

  `BZF_ASSERT_INIT(a_pow_sizes, FOLD_W <= ACC_W)

  // CHUNK WALK
  logic      [COL_CNT_W-1:0] pow_col_q;
  logic      [   BANK_W-1:0] pow_bank_q;  // bank of column pow_col_q
  logic      [  CHUNK_W-1:0] pow_chunk_q;
  logic                      pow_go;
  logic                      p_adv;
  pow_meta_t                 pmeta_q                                 [POW_STAGES];
  pow_meta_t                 pow_meta;
  pow_meta_t                 sq_meta;
  logic                      req_valid_q;
  logic                      fifo_ready;

  assign p_adv = !(req_valid_q && !fifo_ready);
  assign pow_go = p_adv && (pow_col_q < cap_col_i);
  assign sq_meta = pmeta_q[POW_STAGES-1];
  assign rd_bank_o = pow_bank_q;
  assign rd_chunk_o = pow_chunk_q;

  always_comb begin
    pow_meta       = '0;
    pow_meta.valid = pow_go;
    pow_meta.first = pow_chunk_q == '0;
    pow_meta.last  = pow_chunk_q == CHUNK_W'(CHUNKS - 1);
    pow_meta.seg   = SEG_W'(32'(pow_chunk_q) >> $clog2(SEG_CHUNKS));
    pow_meta.bank  = pow_bank_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_col_q   <= '0;
      pow_bank_q  <= '0;
      pow_chunk_q <= '0;
      for (int unsigned stage = 0; stage < POW_STAGES; stage++) begin
        pmeta_q[stage] <= '0;
      end
    end else begin
      if (start_i) begin
        pow_col_q   <= '0;
        pow_bank_q  <= '0;
        pow_chunk_q <= '0;
      end else if (pow_go) begin
        pow_chunk_q <= (pow_chunk_q == CHUNK_W'(CHUNKS - 1)) ? '0 : pow_chunk_q + CHUNK_W'(1);
        if (pow_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          pow_col_q  <= pow_col_q + COL_CNT_W'(1);
          pow_bank_q <= (pow_bank_q == BANK_W'(NBANK - 1)) ? '0 : pow_bank_q + BANK_W'(1);
        end
      end
      if (p_adv) begin
        pmeta_q[0] <= pow_meta;
        for (int unsigned stage = 1; stage < POW_STAGES; stage++) begin
          pmeta_q[stage] <= pmeta_q[stage-1];
        end
      end
    end
  end

  // SQUARES
  // An entry is rounded and made a magnitude, then squared. Squares are summed in a low
  // part of LOW_W bits and a high part, each with its own carries, up to the segment sums,
  // which are joined once per column.
  cplx_held_t                   read_entry_q[CHUNK];
  logic signed [        MW-1:0] round_q     [CHUNK] [2];
  logic        [     MAG_W-1:0] mag_q       [CHUNK] [2];
  logic        [   2*MAG_W-1:0] square      [CHUNK] [2];
  logic        [       LOW_W:0] pair_low_q  [CHUNK];
  logic        [      HIGH_W:0] pair_high_q [CHUNK];
  logic        [     LOW_W+1:0] quad_low_q  [    2];
  logic        [    HIGH_W+1:0] quad_high_q [    2];
  logic        [     LOW_W+2:0] sum_low_q;
  logic        [    HIGH_W+2:0] sum_high_q;
  logic        [ ACC_LOW_W-1:0] acc_low_q   [ SEGS];
  logic        [ACC_HIGH_W-1:0] acc_high_q  [ SEGS];

  always_ff @(posedge clk_i) begin
    if (p_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        read_entry_q[e] <= cplx_held_t'(rd_entries_i[e]);
      end

      for (int unsigned e = 0; e < CHUNK; e++) begin
        round_q[e][0] <= round_held(read_entry_q[e].re);
        round_q[e][1] <= round_held(read_entry_q[e].im);
      end

      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          mag_q[e][part] <= round_q[e][part][MW-1] ? MAG_W'(-round_q[e][part]) :
                                                     MAG_W'(round_q[e][part]);
        end
      end
    end
  end

  for (genvar e = 0; e < CHUNK; e++) begin : g_entry
    for (genvar part = 0; part < 2; part++) begin : g_part
      bzf_prod_mul #(
          .A_W     (MAG_W),
          .B_W     (MAG_W),
          .A_SIGNED(1'b0)
      ) u_square (
        .clk_i (clk_i),
        .en_i  (p_adv),
        .a_i   (mag_q[e][part]),
        .b_i   (mag_q[e][part]),
        .prod_o(square[e][part])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        pair_low_q[e]  <= (LOW_W + 1)'(square[e][0][LOW_W-1:0]) +
                          (LOW_W + 1)'(square[e][1][LOW_W-1:0]);
        pair_high_q[e] <= (HIGH_W + 1)'(square[e][0][SQ_W-1:LOW_W]) +
                          (HIGH_W + 1)'(square[e][1][SQ_W-1:LOW_W]);
      end

      for (int unsigned half = 0; half < 2; half++) begin
        quad_low_q[half] <= (LOW_W + 2)'(pair_low_q[2*half]) + (LOW_W + 2)'(pair_low_q[2*half+1]);
        quad_high_q[half] <= (HIGH_W + 2)'(pair_high_q[2*half]) +
                             (HIGH_W + 2)'(pair_high_q[2*half+1]);
      end

      sum_low_q  <= (LOW_W + 3)'(quad_low_q[0]) + (LOW_W + 3)'(quad_low_q[1]);
      sum_high_q <= (HIGH_W + 3)'(quad_high_q[0]) + (HIGH_W + 3)'(quad_high_q[1]);
    end
  end

  // SEGMENT SUMS AND COLUMN POWER
  logic                          col_end_q;  // the accumulators hold a whole column
  logic        [     BANK_W-1:0] col_end_bank_q;
  logic                          fold_valid;  // fold_power_q holds the column power
  logic                          eseg_used;  // eseg_i is taken this cycle
  logic        [     FOLD_W-1:0] fold_power_q;
  eseg_t                         fold_ecol_q;
  logic        [     BANK_W-1:0] fold_bank_q;
  logic                          drop_valid_q;
  logic        [     FOLD_W-1:0] drop_power_q;
  logic        [      LEN_W-1:0] drop_q;
  eseg_t                         drop_ecol_q;
  logic        [     BANK_W-1:0] drop_bank_q;
  logic        [      RECIP_W:0] cut_twice_q;
  logic signed [RECIP_EXP_W-1:0] cut_exp_q;
  logic        [     BANK_W-1:0] cut_bank_q;
  logic                          cut_valid_q;
  col_req_t                      req_q;
  logic        [      LEN_W-1:0] fold_length;
  logic        [      RECIP_W:0] cut_mant;

  assign fold_length = bit_length(ACC_W'(fold_power_q));
  assign cut_mant = (RECIP_W + 1)'(((RECIP_W + 2)'(cut_twice_q) + (RECIP_W + 2)'(1)) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_end_q    <= 1'b0;
      drop_valid_q <= 1'b0;
      cut_valid_q  <= 1'b0;
      req_valid_q  <= 1'b0;
      for (int unsigned s = 0; s < SEGS; s++) begin
        acc_low_q[s]  <= '0;
        acc_high_q[s] <= '0;
      end
    end else if (p_adv) begin
      col_end_q    <= sq_meta.valid && sq_meta.last;
      drop_valid_q <= fold_valid;
      cut_valid_q  <= drop_valid_q;
      req_valid_q  <= cut_valid_q;
      if (sq_meta.valid) begin
        for (int unsigned s = 0; s < SEGS; s++) begin
          if (sq_meta.first) begin
            acc_low_q[s]  <= (s == 32'(sq_meta.seg)) ? ACC_LOW_W'(sum_low_q) : '0;
            acc_high_q[s] <= (s == 32'(sq_meta.seg)) ? ACC_HIGH_W'(sum_high_q) : '0;
          end else if (s == 32'(sq_meta.seg)) begin
            acc_low_q[s]  <= acc_low_q[s] + ACC_LOW_W'(sum_low_q);
            acc_high_q[s] <= acc_high_q[s] + ACC_HIGH_W'(sum_high_q);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_adv) begin
      col_end_bank_q <= sq_meta.bank;
    end
  end

  // With one segment the joined sum is the column power. With more, each segment sum is
  // aligned to the largest exponent and rounded from floor(2 x), and every add is split
  // at LOW_W bits with its carry registered.
  if (SEGS == 1) begin : g_one_segment
    logic fold_valid_q;

    assign eseg_bank_o = col_end_bank_q;
    assign eseg_used   = col_end_q;
    assign fold_valid  = fold_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fold_valid_q <= 1'b0;
      end else if (p_adv) begin
        fold_valid_q <= col_end_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (p_adv) begin
        fold_power_q <= FOLD_W'({
          (PW_W - LOW_W)'(acc_high_q[0]) + (PW_W - LOW_W)'(acc_low_q[0] >> LOW_W),
          acc_low_q[0][LOW_W-1:0]
        });
        fold_ecol_q <= eseg_i[0];
        fold_bank_q <= col_end_bank_q;
      end
    end
  end else begin : g_segments
    localparam int unsigned STAGES = 7;  // join, exponents, shift, two to round, two to sum

    logic  [      STAGES-1:0] valid_q;
    logic  [      BANK_W-1:0] bank_q    [STAGES-1];  // of stages 0 to STAGES - 2
    eseg_t                    ecol_q    [STAGES-2];  // of stages 1 to STAGES - 2
    logic  [        PW_W-1:0] join_q    [    SEGS];
    logic  [        PW_W-1:0] held_q    [    SEGS];  // joined sums beside their distances
    eseg_t                    dist_q    [    SEGS];
    logic  [          PW_W:0] twice_q   [    SEGS];
    logic  [         LOW_W:0] low_q     [    SEGS];  // low part plus one, with its carry
    logic  [    PW_W-LOW_W:0] high_q    [    SEGS];
    logic  [        PW_W-1:0] rounded_q [    SEGS];
    logic  [   LOW_W+SEG_W:0] seg_low_q;
    logic  [FOLD_W-LOW_W-1:0] seg_high_q[    SEGS];
    eseg_t                    ecol;

    assign eseg_bank_o = bank_q[0];
    assign eseg_used   = valid_q[0];
    assign fold_valid  = valid_q[STAGES-1];

    always_comb begin
      ecol = eseg_i[0];
      for (int unsigned s = 1; s < SEGS; s++) begin
        if (eseg_i[s] > ecol) begin
          ecol = eseg_i[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else if (p_adv) begin
        valid_q <= {valid_q[STAGES-2:0], col_end_q};
      end
    end

    always_ff @(posedge clk_i) begin
      if (p_adv) begin
        bank_q[0] <= col_end_bank_q;
        for (int unsigned stage = 1; stage < STAGES - 1; stage++) begin
          bank_q[stage] <= bank_q[stage-1];
        end
        ecol_q[0] <= ecol;
        for (int unsigned stage = 1; stage < STAGES - 2; stage++) begin
          ecol_q[stage] <= ecol_q[stage-1];
        end

        for (int unsigned s = 0; s < SEGS; s++) begin
          join_q[s] <= {
            (PW_W - LOW_W)'(acc_high_q[s]) + (PW_W - LOW_W)'(acc_low_q[s] >> LOW_W),
            acc_low_q[s][LOW_W-1:0]
          };

          held_q[s] <= join_q[s];
          dist_q[s] <= ecol - eseg_i[s];

          twice_q[s] <= (dist_q[s] == '0) ? {held_q[s], 1'b0} :
                                            (PW_W + 1)'(held_q[s] >> (2 * dist_q[s] - 1));

          low_q[s] <= (LOW_W + 1)'(twice_q[s][LOW_W-1:0]) + (LOW_W + 1)'(1);
          high_q[s] <= twice_q[s][PW_W:LOW_W];

          rounded_q[s] <= PW_W'({high_q[s] + (PW_W - LOW_W + 1)'(low_q[s][LOW_W]),
                                 low_q[s][LOW_W-1:0]} >> 1);
        end

        begin
          automatic logic [LOW_W+SEG_W:0] low = '0;
          for (int unsigned s = 0; s < SEGS; s++) begin
            low += (LOW_W + SEG_W + 1)'(rounded_q[s][LOW_W-1:0]);
            seg_high_q[s] <= (FOLD_W - LOW_W)'(rounded_q[s] >> LOW_W);
          end
          seg_low_q <= low;
        end

        begin
          automatic logic [FOLD_W-LOW_W-1:0] high = (FOLD_W - LOW_W)'(seg_low_q >> LOW_W);
          for (int unsigned s = 0; s < SEGS; s++) begin
            high += seg_high_q[s];
          end
          fold_power_q <= {high, seg_low_q[LOW_W-1:0]};
        end
        fold_ecol_q <= ecol_q[STAGES-3];
        fold_bank_q <= bank_q[STAGES-2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_adv) begin
      drop_q <= (fold_length > LEN_W'(RECIP_W)) ? fold_length - LEN_W'(RECIP_W) : '0;
      drop_power_q <= fold_power_q;
      drop_ecol_q <= fold_ecol_q;
      drop_bank_q <= fold_bank_q;

      cut_twice_q <= (drop_q == '0) ? (RECIP_W + 1)'({drop_power_q, 1'b0}) :
                                      (RECIP_W + 1)'(drop_power_q >> (drop_q - LEN_W'(1)));
      cut_exp_q <= RECIP_EXP_W'(drop_q) + RECIP_EXP_W'(2 * drop_ecol_q);
      cut_bank_q <= drop_bank_q;

      // A mantissa that rounds up to 2^RECIP_W is renormalized.
      req_q.mant <= cut_mant[RECIP_W] ? RECIP_W'(1 << (RECIP_W - 1)) : RECIP_W'(cut_mant);
      req_q.exp <= cut_exp_q + RECIP_EXP_W'(cut_mant[RECIP_W]);
      req_q.bank <= cut_bank_q;
    end
  end

  col_req_t req_out;

  bzf_fifo #(
      .WIDTH($bits(col_req_t)),
      .DEPTH(2)
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (req_valid_q),
    .in_ready_o (fifo_ready),
    .in_data_i  (req_q),
    .out_valid_o(req_valid_o),
    .out_ready_i(req_ready_i),
    .out_data_o (req_out),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()              // occupancy is not needed here
    // verilator lint_on PINCONNECTEMPTY
  );

  assign req_mant_o = req_out.mant;
  assign req_exp_o  = req_out.exp;
  assign req_bank_o = req_out.bank;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_pow_req, req_valid_o, req_ready_i, {req_mant_o, req_exp_o, req_bank_o})
  `BZF_ASSERT(a_pow_behind_capture, pow_col_q <= cap_col_i)
  `BZF_ASSERT(a_pow_rd_bank_range, pow_go |-> (32'(rd_bank_o) < NBANK))
  `BZF_ASSERT(a_pow_eseg_bank_range, eseg_used && p_adv |-> (32'(eseg_bank_o) < NBANK))
  `BZF_COVER(c_pow_stall, req_valid_q && !fifo_ready)

endmodule
