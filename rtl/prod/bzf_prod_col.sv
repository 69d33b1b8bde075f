// Column banks of the weight product: lane capture, column storage and drain into beats.
module bzf_prod_col
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_prod_pkg::*;
#(
  parameter int unsigned NBANK = 6,  // columns between capture and drain
  parameter int unsigned SH_W = 13,
  parameter int unsigned CHUNK = 4,  // entries read per cycle
  localparam int unsigned BANK_W = $clog2(NBANK),
  localparam int unsigned COL_CNT_W = $clog2(NUM_LAYER + 1),
  localparam int unsigned CHUNKS = NUM_ANT / CHUNK,
  localparam int unsigned CHUNK_W = $clog2(CHUNKS),
  localparam int unsigned ESEG_W = $clog2(ACC_W + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,  // a subband was accepted
  input logic run_i,

  // lane results
  input  logic          lane_valid_i,
  output logic          lane_ready_o,
  input  arr_lane_res_t lane_i,

  // bank read of the power pipeline
  output logic [COL_CNT_W-1:0]               cap_col_o,      // columns fully captured
  input  logic [   BANK_W-1:0]               pow_bank_i,
  input  logic [  CHUNK_W-1:0]               pow_chunk_i,
  output logic [    CHUNK-1:0][STORED_W-1:0] pow_entries_o,
  input  logic [   BANK_W-1:0]               eseg_bank_i,
  output logic [     SEGS-1:0][  ESEG_W-1:0] eseg_o,

  // column scales
  input logic                      scale_valid_i,
  input logic        [ BANK_W-1:0] scale_bank_i,
  input logic                      scale_zero_i,
  input logic        [RECIP_W-1:0] scale_mant_i,
  input logic signed [   SH_W-1:0] scale_exp_i,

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
  localparam int unsigned BANK_SLOTS = 2 ** BANK_W;
  localparam int unsigned SEG_SLOTS = 2 ** SEG_W;
  localparam int unsigned SEG_CHUNKS = L / CHUNK;
  localparam int unsigned BEAT_ENTRIES = AXI_DW / ENTRY_BITS;
  localparam int unsigned BEAT_CHUNKS = BEAT_ENTRIES / CHUNK;
  localparam int unsigned SLOT_W = (BEAT_CHUNKS > 1) ? $clog2(BEAT_CHUNKS) : 1;
  localparam int unsigned PROD_W = MW + RECIP_W;
  localparam int unsigned MUL_STAGES = 5;
  localparam int unsigned AMT_W = $clog2(PROD_W);
  localparam int unsigned HALF_OUT_W = IN_W + 2;  // output in half steps, clamped
  localparam int unsigned DRAIN_STAGES = MUL_STAGES + 5;
  localparam logic signed [HALF_OUT_W-1:0] OUT_LIMIT = HALF_OUT_W'(2 ** (IN_W - 1) - 1);
  localparam logic signed [HALF_OUT_W-1:0] HALF_LIMIT = HALF_OUT_W'(2 ** (HALF_OUT_W - 1) - 1);

  typedef logic signed [SH_W-1:0] shift_t;
  typedef logic [ESEG_W-1:0] eseg_t;
  typedef cplx_held_t [CHUNK-1:0] chunk_t;

  typedef struct packed {
    logic               zero;  // column scale is zero
    logic [RECIP_W-1:0] mant;
    shift_t             exp;
  } scale_t;

  typedef struct packed {
    logic             big;     // shift drops every bit
    logic             low;     // no right shift, saturate
    logic [AMT_W-1:0] amount;
  } flags_t;

  typedef struct packed {
    logic              valid;
    logic              beat_end;
    logic              sub_last;
    logic [SLOT_W-1:0] slot;
    logic              zero;
  } drain_meta_t;

  `BZF_ASSERT_INIT(a_col_chunks_fit, (L % CHUNK) == 0 && (BEAT_ENTRIES % CHUNK) == 0 && K <= 32)
  `BZF_ASSERT_INIT(a_col_chunks_pow2, CHUNKS * CHUNK == M && (CHUNKS & (CHUNKS - 1)) == 0)

  // HELPERS
  function automatic logic [BANK_W-1:0] next_bank(logic [BANK_W-1:0] bank);
    return (bank == BANK_W'(NBANK - 1)) ? '0 : bank + BANK_W'(1);
  endfunction

  function automatic logic signed [IN_W-1:0] round_output(logic signed [HALF_OUT_W-1:0] half,
                                                          logic inexact);
    logic                         up;
    logic signed [HALF_OUT_W-1:0] rounded;
    up = !(half[HALF_OUT_W-1] && !inexact);
    rounded = (half + $signed(HALF_OUT_W'(up))) >>> 1;
    if (rounded > OUT_LIMIT) begin
      return IN_W'(OUT_LIMIT);
    end
    if (rounded < -OUT_LIMIT) begin
      return IN_W'(-OUT_LIMIT);
    end
    return IN_W'(rounded);
  endfunction

  // COLUMN BANKS
  cplx_held_t bank_q[NBANK][M];
  eseg_t eseg_q[NBANK][SEGS];
  scale_t scale_q[NBANK];
  logic [NBANK-1:0] scale_valid_q;
  logic [COL_CNT_W-1:0] cap_col_q;
  logic [SEG_W-1:0] cap_seg_q;
  logic [COL_CNT_W-1:0] drain_col_q;  // columns fully drained
  logic cap_or_valid_q;
  logic cap_armed_q;
  logic [ACC_W-1:0] cap_or_q;
  eseg_t cap_eseg_q;
  eseg_t cap_down_q;  // right shift to floor(2 x)
  logic cap_up_q;  // segment exponent zero, shift left by one
  logic [ACC_W-1:0] cap_mask_q;  // bits below floor(2 x)
  logic [BANK_W-1:0] cap_bank_q;  // bank of column cap_col_q
  logic [COL_CNT_W-1:0] wr_col;  // place of this cycle's bank write
  logic [SEG_W-1:0] wr_seg;
  logic [BANK_W-1:0] wr_bank;
  logic cap_count;  // the bank write advances the counters
  logic [1:0] cap_pending;  // results taken and not yet written
  logic cap_room;
  lane_sums_t cap_sums;  // sums of the result being captured
  logic capture;
  logic [ACC_W-1:0] lane_or;
  logic [LEN_W-1:0] cap_length;
  eseg_t cap_eseg;
  cplx_held_t [L-1:0] lane_held;  // lane sums as written into a bank

  assign cap_room  = run_i && (32'(cap_col_q) - 32'(drain_col_q) < NBANK);
  assign cap_col_o = cap_col_q;

  // The OR of all magnitudes (one's complement for negatives) has the bit length
  // of the largest entry, so the segment exponent needs no compare tree.
  always_comb begin
    lane_or = '0;
    for (int unsigned l = 0; l < L; l++) begin
      lane_or |= lane_i.sums[l].re[ACC_W-1] ? ~lane_i.sums[l].re : lane_i.sums[l].re;
      lane_or |= lane_i.sums[l].im[ACC_W-1] ? ~lane_i.sums[l].im : lane_i.sums[l].im;
    end
  end

  // Sums keep MW - 2 magnitude bits, so rounding up stays inside MW bits.
  assign cap_length = bit_length(cap_or_q);
  assign cap_eseg   = (cap_length > LEN_W'(MW - 2)) ? eseg_t'(cap_length - LEN_W'(MW - 2)) : '0;

  // CAPTURE CONTROL
  // A capture registers the OR of the sums, then the segment exponent with its shift and
  // mask, and writes the shifted sums into the bank in its third cycle. With PROD_LANE_COPY
  // the sums are copied in the first cycle, so that the array's result register is free
  // before the next last of a small-build pass arrives. Without it the array holds its
  // result for all three cycles, which the large build's longer passes allow, and no copy
  // of the lane sums is built.
  if (PROD_LANE_COPY) begin : g_lane_copy
    logic cap_ready_q;  // a lane result can be taken in this cycle
    logic cap_ready_d;
    logic [COL_CNT_W-1:0] cap_col_d;
    lane_sums_t sums_q;
    logic take;

    assign take = lane_valid_i && cap_ready_q;
    assign capture = cap_armed_q;
    assign lane_ready_o = cap_ready_q;
    assign cap_sums = sums_q;
    assign cap_pending = 2'(cap_or_valid_q) + 2'(cap_armed_q);

    // A take in the cycle of start_i is the first result of the new subband. A result taken
    // before it belongs to the subband that start_i ends, so its capture is dropped and its
    // bank write does not count.
    assign wr_col = cap_col_q;
    assign wr_seg = cap_seg_q;
    assign wr_bank = cap_bank_q;
    assign cap_count = capture && !start_i;

    // The ready is registered, so it counts the column that this cycle's bank write completes.
    always_comb begin
      cap_col_d = cap_col_q;
      if (start_i) begin
        cap_col_d = '0;
      end else if (capture && cap_seg_q == SEG_W'(SEGS - 1)) begin
        cap_col_d = cap_col_q + COL_CNT_W'(1);
      end
    end

    assign cap_ready_d = run_i && !start_i && !take && !cap_or_valid_q &&
                         (32'(cap_col_d) - 32'(drain_col_q) < NBANK);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cap_ready_q    <= 1'b0;
        cap_or_valid_q <= 1'b0;
        cap_armed_q    <= 1'b0;
      end else begin
        cap_ready_q    <= cap_ready_d;
        cap_or_valid_q <= take;
        cap_armed_q    <= cap_or_valid_q && !start_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (cap_ready_q) begin
        cap_or_q <= lane_or;
        sums_q   <= lane_i.sums;
      end
    end

    `BZF_ASSERT(a_col_lane_order,
                take |-> lane_i.tag == (start_i ? '0 : {3'(cap_seg_q), 5'(cap_col_q)}))
    `BZF_ASSERT(a_col_take_alone, cap_ready_q |-> !(cap_or_valid_q || cap_armed_q))
    `BZF_ASSERT(a_col_take_room, take |-> cap_room)
  end else begin : g_lane_held
    assign capture = lane_valid_i && cap_armed_q;
    assign lane_ready_o = cap_armed_q;
    assign cap_sums = lane_i.sums;
    assign cap_pending = '0;

    // The take is the bank write here, so a write in the cycle of start_i goes to the first
    // place of the new subband and is counted from there. The result held across start_i
    // was never taken, and its capture runs on.
    assign wr_col = start_i ? '0 : cap_col_q;
    assign wr_seg = start_i ? '0 : cap_seg_q;
    assign wr_bank = start_i ? '0 : cap_bank_q;
    assign cap_count = capture;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cap_or_valid_q <= 1'b0;
        cap_armed_q    <= 1'b0;
      end else if (capture) begin
        cap_or_valid_q <= 1'b0;
        cap_armed_q    <= 1'b0;
      end else if (cap_or_valid_q) begin
        cap_or_valid_q <= 1'b0;
        cap_armed_q    <= 1'b1;
      end else if (lane_valid_i && cap_room && !cap_armed_q) begin
        cap_or_valid_q <= 1'b1;
      end
    end

    // The OR register loads from the capture state alone, so the lane valid stays off its
    // enable.
    always_ff @(posedge clk_i) begin
      if (!(cap_or_valid_q || cap_armed_q)) begin
        cap_or_q <= lane_or;
      end
    end

    `BZF_ASSERT(a_col_lane_order, capture |-> lane_i.tag == {3'(wr_seg), 5'(wr_col)})
    `BZF_ASSERT(a_col_lane_held, (cap_or_valid_q || cap_armed_q) |-> lane_valid_i)
  end

  // The shift and the mask are decoded from the bit length directly, in parallel with the
  // exponent.
  always_ff @(posedge clk_i) begin
    if (cap_or_valid_q) begin
      cap_eseg_q <= cap_eseg;
      cap_up_q   <= (cap_length <= LEN_W'(MW - 2));
      cap_down_q <= (cap_length <= LEN_W'(MW - 1)) ? '0 : eseg_t'(cap_length - LEN_W'(MW - 1));
      for (int unsigned b = 0; b < ACC_W; b++) begin
        cap_mask_q[b] <= (32'(cap_length) > b + MW - 1);
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      automatic logic signed [ACC_W-1:0] re = cap_sums[l].re;
      automatic logic signed [ACC_W-1:0] im = cap_sums[l].im;
      lane_held[l].re.twice   = cap_up_q ? (MW + 1)'(re <<< 1) : (MW + 1)'(re >>> cap_down_q);
      lane_held[l].im.twice   = cap_up_q ? (MW + 1)'(im <<< 1) : (MW + 1)'(im >>> cap_down_q);
      lane_held[l].re.inexact = |(re & cap_mask_q);
      lane_held[l].im.inexact = |(im & cap_mask_q);
    end
  end

  // Every bank entry is written from one place, lane m % L of segment m / L, so the write
  // decode is a compare per bank and segment.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      if (capture && wr_bank == BANK_W'(b)) begin
        for (int unsigned m = 0; m < M; m++) begin
          if (32'(wr_seg) == m / L) begin
            bank_q[b][m] <= lane_held[m%L];
          end
        end
        for (int unsigned s = 0; s < SEGS; s++) begin
          if (32'(wr_seg) == s) begin
            eseg_q[b][s] <= cap_eseg_q;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NBANK; b++) begin
      if (scale_valid_i && scale_bank_i == BANK_W'(b)) begin
        scale_q[b].zero <= scale_zero_i;
        scale_q[b].mant <= scale_mant_i;
        scale_q[b].exp  <= scale_exp_i;
      end
    end
  end

  // DRAIN, CHUNK entries a cycle into W beats
  // Stages: read, round, five of the scale multiply, two to shift with a sticky bit, round and
  // clamp.
  logic [CHUNK_W-1:0] drain_chunk_q;
  logic [BANK_W-1:0] drain_bank_q;  // bank of column drain_col_q
  logic drain_go;
  logic d_adv;
  drain_meta_t meta_q[DRAIN_STAGES];
  drain_meta_t drain_meta;
  drain_meta_t out_meta;
  cplx_held_t read_entry_q[CHUNK];
  logic [RECIP_W-1:0] read_mant_q;
  shift_t read_shift_q;
  logic signed [MW-1:0] round_value_q[CHUNK][2];
  logic [RECIP_W-1:0] round_mant_q;
  flags_t flags_q[MUL_STAGES+1];
  logic [PROD_W-1:0] prod[CHUNK][2];
  logic signed [HALF_OUT_W-1:0] half_q[CHUNK][2];  // floor(2 x), clamped
  logic half_inexact_q[CHUNK][2];
  logic signed [PROD_W-1:0] coarse_q[CHUNK][2];  // shifted by the multiple of eight
  logic coarse_inexact_q[CHUNK][2];
  logic coarse_zero_q[CHUNK][2];
  flags_t fine_flags_q;  // amount holds the rest of the shift
  cplx16_t [CHUNK-1:0] out_q;
  cplx16_t [BEAT_ENTRIES-1:0] beat_q;
  flags_t prod_flags;

  // BANK READS
  // NBANK need not be a power of two, and the large build has one segment behind a one-bit
  // index, so every read selects from a packed view padded to each code of its index. The
  // banks themselves are only read at constant places.
  chunk_t [BANK_SLOTS-1:0][CHUNKS-1:0] chunk_slots;
  logic [BANK_SLOTS-1:0][SEGS-1:0][ESEG_W-1:0] eseg_slots;
  scale_t [BANK_SLOTS-1:0] scale_slots;
  logic [BANK_SLOTS-1:0] scale_valid_slots;
  eseg_t [SEG_SLOTS-1:0] drain_eseg_slots;
  chunk_t drain_entries;
  scale_t drain_scale;
  logic [SEGS-1:0][ESEG_W-1:0] drain_esegs;
  logic [SEG_W-1:0] drain_seg;

  for (genvar slot = 0; slot < BANK_SLOTS; slot++) begin : g_bank_slot
    localparam int unsigned SOURCE = pad_source(slot, NBANK, BANK_W);

    for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
      for (genvar e = 0; e < CHUNK; e++) begin : g_entry
        assign chunk_slots[slot][chunk][e] = bank_q[SOURCE][chunk*CHUNK+e];
      end
    end
    for (genvar s = 0; s < SEGS; s++) begin : g_seg
      assign eseg_slots[slot][s] = eseg_q[SOURCE][s];
    end
    assign scale_slots[slot]       = scale_q[SOURCE];
    assign scale_valid_slots[slot] = scale_valid_q[SOURCE];
  end

  for (genvar slot = 0; slot < SEG_SLOTS; slot++) begin : g_seg_slot
    assign drain_eseg_slots[slot] = drain_esegs[pad_source(slot, SEGS, SEG_W)];
  end

  assign pow_entries_o = chunk_slots[pow_bank_i][pow_chunk_i];
  assign eseg_o = eseg_slots[eseg_bank_i];
  assign drain_entries = chunk_slots[drain_bank_q][drain_chunk_q];
  assign drain_scale = scale_slots[drain_bank_q];
  assign drain_esegs = eseg_slots[drain_bank_q];

  assign out_meta = meta_q[DRAIN_STAGES-1];
  assign d_adv = !(out_meta.valid && out_meta.beat_end && !beat_ready_i);
  assign drain_go = d_adv && run_i && (drain_col_q < COL_CNT_W'(K)) &&
                    scale_valid_slots[drain_bank_q];
  assign drain_seg = SEG_W'(32'(drain_chunk_q) >> $clog2(SEG_CHUNKS));
  assign prod_flags = flags_q[MUL_STAGES];

  always_comb begin
    drain_meta = '0;
    drain_meta.valid = drain_go;
    drain_meta.beat_end = (32'(drain_chunk_q) & (BEAT_CHUNKS - 1)) == BEAT_CHUNKS - 1;
    drain_meta.sub_last = (drain_col_q == COL_CNT_W'(K - 1)) &&
                          (drain_chunk_q == CHUNK_W'(CHUNKS - 1));
    drain_meta.slot = SLOT_W'(32'(drain_chunk_q) & (BEAT_CHUNKS - 1));
    drain_meta.zero = drain_scale.zero;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_col_q     <= '0;
      cap_bank_q    <= '0;
      cap_seg_q     <= '0;
      drain_col_q   <= '0;
      drain_bank_q  <= '0;
      drain_chunk_q <= '0;
      scale_valid_q <= '0;
      for (int unsigned d = 0; d < DRAIN_STAGES; d++) begin
        meta_q[d] <= '0;
      end
    end else begin
      if (start_i) begin
        cap_col_q     <= '0;
        cap_bank_q    <= '0;
        cap_seg_q     <= '0;
        drain_col_q   <= '0;
        drain_bank_q  <= '0;
        drain_chunk_q <= '0;
      end
      if (cap_count) begin
        if (wr_seg == SEG_W'(SEGS - 1)) begin
          cap_seg_q  <= '0;
          cap_col_q  <= wr_col + COL_CNT_W'(1);
          cap_bank_q <= next_bank(wr_bank);
        end else begin
          cap_seg_q <= wr_seg + SEG_W'(1);
        end
      end
      for (int unsigned b = 0; b < NBANK; b++) begin
        if (scale_valid_i && scale_bank_i == BANK_W'(b)) begin
          scale_valid_q[b] <= 1'b1;
        end else if (drain_go && drain_bank_q == BANK_W'(b) &&
                     drain_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          scale_valid_q[b] <= 1'b0;
        end
      end
      if (drain_go) begin
        drain_chunk_q <= (drain_chunk_q == CHUNK_W'(CHUNKS - 1)) ? '0 : drain_chunk_q + CHUNK_W'(1);
        if (drain_chunk_q == CHUNK_W'(CHUNKS - 1)) begin
          drain_col_q  <= drain_col_q + COL_CNT_W'(1);
          drain_bank_q <= next_bank(drain_bank_q);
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

  // READ AND ROUND
  always_ff @(posedge clk_i) begin
    if (d_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        read_entry_q[e] <= drain_entries[e];
      end
      read_mant_q  <= drain_scale.mant;
      read_shift_q <= -(drain_scale.exp + shift_t'(drain_eseg_slots[drain_seg]));

      for (int unsigned e = 0; e < CHUNK; e++) begin
        round_value_q[e][0] <= round_held(read_entry_q[e].re);
        round_value_q[e][1] <= round_held(read_entry_q[e].im);
      end
      round_mant_q <= read_mant_q;
      flags_q[0].big    <= read_shift_q >= $signed(SH_W'(PROD_W));
      flags_q[0].low    <= (read_shift_q <= shift_t'(0));
      flags_q[0].amount <= AMT_W'(read_shift_q);
      for (int unsigned stage = 1; stage <= MUL_STAGES; stage++) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  // SCALE MULTIPLY
  for (genvar e = 0; e < CHUNK; e++) begin : g_entry
    for (genvar part = 0; part < 2; part++) begin : g_part
      bzf_prod_mul #(
          .A_W      (MW),
          .B_W      (RECIP_W),
          .A_SIGNED (1'b1),
          .ROW_STAGE(1'b1)
      ) u_mul (
        .clk_i (clk_i),
        .en_i  (d_adv),
        .a_i   (round_value_q[e][part]),
        .b_i   (round_mant_q),
        .prod_o(prod[e][part])
      );
    end
  end

  // The output is rounded from floor(2 x) and a sticky bit, so no stage adds more than
  // the output width. The shift to floor(2 x) is made by multiples of eight, then by the
  // rest, because one shift amount steers every bit of the eight products.
  always_ff @(posedge clk_i) begin
    if (d_adv) begin
      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          automatic logic signed [PROD_W-1:0] value = prod[e][part];
          automatic logic [AMT_W-1:0] coarse = (prod_flags.amount - AMT_W'(1)) & ~AMT_W'(7);
          coarse_q[e][part]         <= value >>> coarse;
          coarse_inexact_q[e][part] <= |(value & ~({PROD_W{1'b1}} << coarse));
          coarse_zero_q[e][part]    <= (value == '0);
        end
      end
      fine_flags_q        <= prod_flags;
      fine_flags_q.amount <= (prod_flags.amount - AMT_W'(1)) & AMT_W'(7);

      for (int unsigned e = 0; e < CHUNK; e++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          automatic logic signed [PROD_W-1:0] value = coarse_q[e][part];
          automatic logic signed [PROD_W-1:0] shifted;
          automatic logic [PROD_W-HALF_OUT_W:0] top;
          shifted = value >>> fine_flags_q.amount;
          top = shifted[PROD_W-1:HALF_OUT_W-1];
          if (fine_flags_q.big || coarse_zero_q[e][part]) begin
            half_q[e][part] <= '0;
          end else if (fine_flags_q.low || !((&top) || !(|top))) begin
            half_q[e][part] <= value[PROD_W-1] ? -HALF_LIMIT : HALF_LIMIT;
          end else begin
            half_q[e][part] <= HALF_OUT_W'(shifted);
          end
          half_inexact_q[e][part] <= coarse_inexact_q[e][part] ||
                                     |(value & ~({PROD_W{1'b1}} << fine_flags_q.amount));
        end
      end

      for (int unsigned e = 0; e < CHUNK; e++) begin
        out_q[e].re <= round_output(half_q[e][0], half_inexact_q[e][0]);
        out_q[e].im <= round_output(half_q[e][1], half_inexact_q[e][1]);
      end

      for (int unsigned slot = 0; slot < BEAT_CHUNKS; slot++) begin
        if (out_meta.valid && 32'(out_meta.slot) == slot) begin
          for (int unsigned e = 0; e < CHUNK; e++) begin
            beat_q[slot*CHUNK+e] <= out_meta.zero ? '0 : out_q[e];
          end
        end
      end
    end
  end

  // OUTPUT BEATS
  always_comb begin
    automatic cplx16_t [BEAT_ENTRIES-1:0] entries = beat_q;
    for (int unsigned slot = 0; slot < BEAT_CHUNKS; slot++) begin
      if (32'(out_meta.slot) == slot) begin
        for (int unsigned e = 0; e < CHUNK; e++) begin
          entries[slot*CHUNK+e] = out_meta.zero ? '0 : out_q[e];
        end
      end
    end
    beat_data_o = entries;
  end

  assign beat_valid_o = out_meta.valid && out_meta.beat_end;
  assign beat_last_o  = out_meta.sub_last;

  // CHECKS
  `BZF_ASSERT(a_col_scale_free, scale_valid_i |-> !scale_valid_slots[scale_bank_i])
  `BZF_ASSERT(a_col_beat_held, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable
                               ({beat_data_o, beat_last_o}))
  `BZF_ASSERT(a_col_cap_bank_range, capture |-> (32'(wr_bank) < NBANK))
  `BZF_ASSERT(a_col_cap_seg_range, capture |-> (32'(wr_seg) < SEGS))
  `BZF_ASSERT(a_col_scale_bank_range, scale_valid_i |-> (32'(scale_bank_i) < NBANK))
  `BZF_ASSERT(a_col_drain_bank_range, run_i |-> (32'(drain_bank_q) < NBANK))
  `BZF_ASSERT(a_col_drain_seg_range, drain_go |-> (32'(drain_seg) < SEGS))
  `BZF_COVER(c_col_bank_full, lane_valid_i && !cap_room)

`ifndef SYNTHESIS
  // Lane handshakes since the last start_i, to catch a result that is taken and lost.
  int unsigned taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 0;
    end else if (start_i) begin
      taken_q <= 32'(lane_valid_i && lane_ready_o);
    end else if (lane_valid_i && lane_ready_o) begin
      taken_q <= taken_q + 1;
    end
  end

  `BZF_ASSERT(a_col_lane_counted,
              taken_q == 32'(cap_col_q) * SEGS + 32'(cap_seg_q) + 32'(cap_pending))
  `BZF_COVER(c_col_take_at_start, start_i && lane_valid_i && lane_ready_o)
`endif

endmodule
