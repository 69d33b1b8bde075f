// Eight complex multiply lanes and a carry-save adder tree, subtracted from a start value.
module bzf_chol_mac
  import bzf_pkg::*;
#(
  parameter int unsigned LANES = 8,
  parameter int unsigned A_W = 48,
  parameter int unsigned B_W = 32,
  parameter int unsigned SUM_W = 88,
  parameter int unsigned INFO_W = 3 + 2 * LAYER_W  // slot, inverse, partial, row, column
) (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  input logic in_first_i,
  input logic in_last_i,
  input logic [INFO_W-1:0] in_info_i,
  input logic signed [LANES-1:0][A_W-1:0] a_re_i,
  input logic signed [LANES-1:0][A_W-1:0] a_im_i,
  input logic signed [LANES-1:0][B_W-1:0] b_re_i,
  input logic signed [LANES-1:0][B_W-1:0] b_im_i,
  output logic [INFO_W-1:0] ahead_info_o,  // two stages before the lookahead
  output logic look_valid_o,  // first chunk enters the accumulator next
  output logic [INFO_W-1:0] look_info_o,
  input logic signed [SUM_W-1:0] init_re_i,
  input logic signed [SUM_W-1:0] init_im_i,
  output logic out_valid_o,
  output logic [INFO_W-1:0] out_info_o,
  output logic signed [SUM_W-1:0] out_re_o,
  output logic signed [SUM_W-1:0] out_im_o,
  output logic busy_o
);

  `include "bzf_assert.svh"

  localparam int unsigned MUL_LATENCY = 2;  // bzf_chol_mul_cs
  localparam int unsigned DEPTH = 1 + MUL_LATENCY + 1;  // before the accumulator
  localparam int unsigned LOW_W = SUM_W / 2;  // the accumulator add is split here
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned CARRY_W = 2;
  localparam int unsigned TERMS = 4 * LANES + 1;  // both vectors of two products a lane, and a constant

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [INFO_W-1:0] info;
  } ctrl_t;

  // CONTROL PIPELINE
  ctrl_t ctrl_q[DEPTH+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s <= DEPTH; s++) begin
        ctrl_q[s] <= '0;
      end
    end else begin
      ctrl_q[0] <= '{valid: in_valid_i, first: in_first_i, last: in_last_i, info: in_info_i};
      for (int s = 1; s <= DEPTH; s++) begin
        ctrl_q[s] <= ctrl_q[s-1];
      end
    end
  end

  // OPERAND REGISTERS
  // Each multiplier reads operands of its own, and each operand bit is held
  // in several copies that share out its partial products, all kept apart in
  // synthesis. A single register drove some fifty gates per multiplier.
  localparam int unsigned A_COPIES = 2;
  localparam int unsigned B_COPIES = 3;

  typedef logic signed [A_COPIES-1:0][A_W-1:0] a_copies_t;
  typedef logic signed [B_COPIES-1:0][B_W-1:0] b_copies_t;

  (* keep *)a_copies_t a_rr_q[LANES];
  (* keep *)b_copies_t b_rr_q[LANES];
  (* keep *)a_copies_t a_ii_q[LANES];
  (* keep *)b_copies_t b_ii_q[LANES];
  (* keep *)a_copies_t a_ri_q[LANES];
  (* keep *)b_copies_t b_ri_q[LANES];
  (* keep *)a_copies_t a_ir_q[LANES];
  (* keep *)b_copies_t b_ir_q[LANES];

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      a_rr_q[l] <= {A_COPIES{a_re_i[l]}};
      b_rr_q[l] <= {B_COPIES{b_re_i[l]}};
      a_ii_q[l] <= {A_COPIES{a_im_i[l]}};
      b_ii_q[l] <= {B_COPIES{b_im_i[l]}};
      a_ri_q[l] <= {A_COPIES{a_re_i[l]}};
      b_ri_q[l] <= {B_COPIES{b_im_i[l]}};
      a_ir_q[l] <= {A_COPIES{a_im_i[l]}};
      b_ir_q[l] <= {B_COPIES{b_re_i[l]}};
    end
  end

  // LANE MULTIPLIERS
  // Products stay as a sum and a carry vector, so no carry chain is built
  // before the accumulator.
  logic [LANES-1:0][SUM_W-1:0] sum_rr;
  logic [LANES-1:0][SUM_W-1:0] carry_rr;
  logic [LANES-1:0][SUM_W-1:0] sum_ii;
  logic [LANES-1:0][SUM_W-1:0] carry_ii;
  logic [LANES-1:0][SUM_W-1:0] sum_ri;
  logic [LANES-1:0][SUM_W-1:0] carry_ri;
  logic [LANES-1:0][SUM_W-1:0] sum_ir;
  logic [LANES-1:0][SUM_W-1:0] carry_ir;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bzf_chol_mul_cs #(
        .A_W     (A_W),
        .B_W     (B_W),
        .OUT_W   (SUM_W),
        .A_COPIES(A_COPIES),
        .B_COPIES(B_COPIES)
    ) u_mul_rr (
      .clk_i  (clk_i),
      .a_i    (a_rr_q[l]),
      .b_i    (b_rr_q[l]),
      .sum_o  (sum_rr[l]),
      .carry_o(carry_rr[l])
    );

    bzf_chol_mul_cs #(
        .A_W     (A_W),
        .B_W     (B_W),
        .OUT_W   (SUM_W),
        .A_COPIES(A_COPIES),
        .B_COPIES(B_COPIES)
    ) u_mul_ii (
      .clk_i  (clk_i),
      .a_i    (a_ii_q[l]),
      .b_i    (b_ii_q[l]),
      .sum_o  (sum_ii[l]),
      .carry_o(carry_ii[l])
    );

    bzf_chol_mul_cs #(
        .A_W     (A_W),
        .B_W     (B_W),
        .OUT_W   (SUM_W),
        .A_COPIES(A_COPIES),
        .B_COPIES(B_COPIES)
    ) u_mul_ri (
      .clk_i  (clk_i),
      .a_i    (a_ri_q[l]),
      .b_i    (b_ri_q[l]),
      .sum_o  (sum_ri[l]),
      .carry_o(carry_ri[l])
    );

    bzf_chol_mul_cs #(
        .A_W     (A_W),
        .B_W     (B_W),
        .OUT_W   (SUM_W),
        .A_COPIES(A_COPIES),
        .B_COPIES(B_COPIES)
    ) u_mul_ir (
      .clk_i  (clk_i),
      .a_i    (a_ir_q[l]),
      .b_i    (b_ir_q[l]),
      .sum_o  (sum_ir[l]),
      .carry_o(carry_ir[l])
    );
  end

  // CARRY-SAVE TREE
  // Re sums rr - ii over the lanes, with -v written as ~v + 1 for each of
  // the 2 LANES vectors of ii, so the constant is 2 LANES.
  logic [TERMS-1:0][SUM_W-1:0] terms_re;
  logic [TERMS-1:0][SUM_W-1:0] terms_im;
  logic [SUM_W-1:0] tree_sum_re;
  logic [SUM_W-1:0] tree_carry_re;
  logic [SUM_W-1:0] tree_sum_im;
  logic [SUM_W-1:0] tree_carry_im;
  logic [SUM_W-1:0] tree_sum_re_q;
  logic [SUM_W-1:0] tree_carry_re_q;
  logic [SUM_W-1:0] tree_sum_im_q;
  logic [SUM_W-1:0] tree_carry_im_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      terms_re[4*l]   = sum_rr[l];
      terms_re[4*l+1] = carry_rr[l];
      terms_re[4*l+2] = ~sum_ii[l];
      terms_re[4*l+3] = ~carry_ii[l];
      terms_im[4*l]   = sum_ri[l];
      terms_im[4*l+1] = carry_ri[l];
      terms_im[4*l+2] = sum_ir[l];
      terms_im[4*l+3] = carry_ir[l];
    end
    terms_re[TERMS-1] = SUM_W'(2 * LANES);
    terms_im[TERMS-1] = '0;
  end

  bzf_chol_csa #(
      .N(TERMS),
      .W(SUM_W)
  ) u_tree_re (
    .in_i   (terms_re),
    .sum_o  (tree_sum_re),
    .carry_o(tree_carry_re)
  );

  bzf_chol_csa #(
      .N(TERMS),
      .W(SUM_W)
  ) u_tree_im (
    .in_i   (terms_im),
    .sum_o  (tree_sum_im),
    .carry_o(tree_carry_im)
  );

  always_ff @(posedge clk_i) begin
    tree_sum_re_q   <= tree_sum_re;
    tree_carry_re_q <= tree_carry_re;
    tree_sum_im_q   <= tree_sum_im;
    tree_carry_im_q <= tree_carry_im;
  end

  // ACCUMULATOR
  // acc = start - sum - carry, as start + ~sum + ~carry + 2. The add is split
  // at LOW_W and the high half follows a cycle later with the carry of the
  // low half. The start value is looked up from the stage before and
  // registered by the writeback, and its high half is kept for that cycle.
  typedef struct packed {
    logic [LOW_W-1:0]   low;
    logic [CARRY_W-1:0] carry;
  } low_t;

  localparam int unsigned ADD_W = LOW_W + CARRY_W;  // one half with room for its carry out
  localparam int unsigned SLICES = 4;  // control copies per half of an accumulator
  localparam int unsigned SLICE_W = (LOW_W + SLICES - 1) / SLICES;

  typedef logic [ADD_W-1:0] add_t;

  typedef struct packed {
    logic valid;
    logic first;
  } low_copy_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } high_copy_t;

  function automatic add_t [1:0] compress(add_t a, add_t b, add_t c);
    return {add_t'(((a & b) | (a & c) | (b & c)) << 1), add_t'(a ^ b ^ c)};
  endfunction

  // Parallel-prefix add of depth log2 ADD_W. Synthesis built the plain add
  // of each half as ripple chains that missed the clock, so the carries are
  // spelled out here.
  function automatic add_t add_fast(add_t [1:0] pair);
    add_t carry_out;  // bit i: carry out of bits i..0
    add_t through;  // bit i: a carry passes bits i..0
    carry_out = pair[0] & pair[1];
    through   = pair[0] ^ pair[1];
    for (int span = 1; span < ADD_W; span = 2 * span) begin
      for (int i = ADD_W - 1; i >= span; i--) begin
        carry_out[i] = carry_out[i] | (through[i] & carry_out[i-span]);
        through[i]   = through[i] & through[i-span];
      end
    end
    return pair[0] ^ pair[1] ^ {carry_out[ADD_W-2:0], 1'b0};
  endfunction

  // start - sum - carry as start + ~sum + ~carry + 2, two levels of full
  // adders and one add
  function automatic low_t subtract_low(logic [LOW_W-1:0] start, logic [LOW_W-1:0] sum,
                                        logic [LOW_W-1:0] carry);
    logic [LOW_W-1:0] sum_inverted;
    logic [LOW_W-1:0] carry_inverted;
    add_t [      1:0] first;
    add_t             total;
    sum_inverted = ~sum;
    carry_inverted = ~carry;
    first = compress(add_t'(start), add_t'(sum_inverted), add_t'(carry_inverted));
    total = add_fast(compress(first[0], first[1], add_t'(2)));
    return '{low: total[LOW_W-1:0], carry: total[LOW_W+:CARRY_W]};
  endfunction

  // ~sum + ~carry of the high half, formed in the cycle of the low half. The
  // carry out of the top is dropped, as the sum wraps.
  function automatic logic [HIGH_W-1:0] negate_high(logic [HIGH_W-1:0] sum,
                                                    logic [HIGH_W-1:0] carry);
    return HIGH_W'(add_fast({~add_t'(sum), ~add_t'(carry)}));
  endfunction

  function automatic logic [HIGH_W-1:0] add_high(
      logic [HIGH_W-1:0] start, logic [HIGH_W-1:0] negated, logic [CARRY_W-1:0] carry_in);
    /* verilator lint_off UNUSEDSIGNAL */
    add_t total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add_fast(compress(add_t'(start), add_t'(negated), add_t'(carry_in)));
    return total[HIGH_W-1:0];
  endfunction

  // Start value of one half, each slice chosen by its own copy of the first flag
  function automatic logic [LOW_W-1:0] pick_start(logic [SLICES-1:0] first, logic [LOW_W-1:0] init,
                                                  logic [LOW_W-1:0] acc);
    logic [LOW_W-1:0] start;
    for (int b = 0; b < LOW_W; b++) begin
      start[b] = first[b/SLICE_W] ? init[b] : acc[b];
    end
    return start;
  endfunction

  // CONTROL COPIES
  // Every slice of each half of both accumulators reads its own copy of the
  // accumulator control, kept apart in synthesis, because a single register
  // drove the enables and start selects of some 90 bits each.
  (* keep *)low_copy_t  low_re_copy_q [SLICES];
  (* keep *)low_copy_t  low_im_copy_q [SLICES];
  (* keep *)high_copy_t high_re_copy_q[SLICES];
  (* keep *)high_copy_t high_im_copy_q[SLICES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < SLICES; c++) begin
        low_re_copy_q[c]  <= '0;
        low_im_copy_q[c]  <= '0;
        high_re_copy_q[c] <= '0;
        high_im_copy_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < SLICES; c++) begin
        low_re_copy_q[c]  <= '{ctrl_q[DEPTH-2].valid, ctrl_q[DEPTH-2].first};
        low_im_copy_q[c]  <= '{ctrl_q[DEPTH-2].valid, ctrl_q[DEPTH-2].first};
        high_re_copy_q[c] <= '{ctrl_q[DEPTH-1].valid, ctrl_q[DEPTH-1].first, ctrl_q[DEPTH-1].last};
        high_im_copy_q[c] <= '{ctrl_q[DEPTH-1].valid, ctrl_q[DEPTH-1].first, ctrl_q[DEPTH-1].last};
      end
    end
  end

  logic [SLICES-1:0] low_re_first;
  logic [SLICES-1:0] low_im_first;
  logic [SLICES-1:0] high_re_first;
  logic [SLICES-1:0] high_im_first;

  always_comb begin
    for (int c = 0; c < SLICES; c++) begin
      low_re_first[c]  = low_re_copy_q[c].first;
      low_im_first[c]  = low_im_copy_q[c].first;
      high_re_first[c] = high_re_copy_q[c].first;
      high_im_first[c] = high_im_copy_q[c].first;
    end
  end

  // TWO HALVES
  low_t              acc_low_re;
  low_t              acc_low_im;
  low_t              acc_low_re_q;
  low_t              acc_low_im_q;
  logic [HIGH_W-1:0] acc_high_re;
  logic [HIGH_W-1:0] acc_high_im;
  logic [HIGH_W-1:0] acc_high_re_q;
  logic [HIGH_W-1:0] acc_high_im_q;
  logic [HIGH_W-1:0] negated_high_re_q;
  logic [HIGH_W-1:0] negated_high_im_q;
  logic [HIGH_W-1:0] init_high_re_q;
  logic [HIGH_W-1:0] init_high_im_q;
  logic [ LOW_W-1:0] out_low_re_q;
  logic [ LOW_W-1:0] out_low_im_q;
  logic              out_valid_q;
  logic [INFO_W-1:0] out_info_q;

  assign ahead_info_o = ctrl_q[DEPTH-4].info;
  assign look_valid_o = ctrl_q[DEPTH-2].valid && ctrl_q[DEPTH-2].first;
  assign look_info_o = ctrl_q[DEPTH-2].info;

  assign acc_low_re = subtract_low(
      pick_start(
          low_re_first, init_re_i[LOW_W-1:0], acc_low_re_q.low
      ),
      tree_sum_re_q[LOW_W-1:0],
      tree_carry_re_q[LOW_W-1:0]
  );
  assign acc_low_im = subtract_low(
      pick_start(
          low_im_first, init_im_i[LOW_W-1:0], acc_low_im_q.low
      ),
      tree_sum_im_q[LOW_W-1:0],
      tree_carry_im_q[LOW_W-1:0]
  );
  assign acc_high_re = add_high(
      pick_start(
          high_re_first, init_high_re_q, acc_high_re_q
      ),
      negated_high_re_q,
      acc_low_re_q.carry
  );
  assign acc_high_im = add_high(
      pick_start(
          high_im_first, init_high_im_q, acc_high_im_q
      ),
      negated_high_im_q,
      acc_low_im_q.carry
  );

  // The high half's operands are read only in the cycle after a valid low
  // half, so they load on every cycle.
  always_ff @(posedge clk_i) begin
    negated_high_re_q <= negate_high(tree_sum_re_q[SUM_W-1:LOW_W], tree_carry_re_q[SUM_W-1:LOW_W]);
    negated_high_im_q <= negate_high(tree_sum_im_q[SUM_W-1:LOW_W], tree_carry_im_q[SUM_W-1:LOW_W]);
    init_high_re_q    <= init_re_i[SUM_W-1:LOW_W];
    init_high_im_q    <= init_im_i[SUM_W-1:LOW_W];
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < LOW_W; b++) begin
      if (low_re_copy_q[b/SLICE_W].valid) begin
        acc_low_re_q.low[b] <= acc_low_re.low[b];
      end
      if (low_im_copy_q[b/SLICE_W].valid) begin
        acc_low_im_q.low[b] <= acc_low_im.low[b];
      end
      if (high_re_copy_q[b/SLICE_W].valid) begin
        acc_high_re_q[b] <= acc_high_re[b];
      end
      if (high_im_copy_q[b/SLICE_W].valid) begin
        acc_high_im_q[b] <= acc_high_im[b];
      end
      if (high_re_copy_q[b/SLICE_W].valid && high_re_copy_q[b/SLICE_W].last) begin
        out_low_re_q[b] <= acc_low_re_q.low[b];
      end
      if (high_im_copy_q[b/SLICE_W].valid && high_im_copy_q[b/SLICE_W].last) begin
        out_low_im_q[b] <= acc_low_im_q.low[b];
      end
    end
    if (low_re_copy_q[SLICES-1].valid) begin
      acc_low_re_q.carry <= acc_low_re.carry;
    end
    if (low_im_copy_q[SLICES-1].valid) begin
      acc_low_im_q.carry <= acc_low_im.carry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_info_q  <= '0;
    end else begin
      out_valid_q <= ctrl_q[DEPTH].valid && ctrl_q[DEPTH].last;
      if (ctrl_q[DEPTH].valid && ctrl_q[DEPTH].last) begin
        out_info_q <= ctrl_q[DEPTH].info;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_info_o  = out_info_q;
  assign out_re_o    = {acc_high_re_q, out_low_re_q};
  assign out_im_o    = {acc_high_im_q, out_low_im_q};

  always_comb begin
    busy_o = out_valid_q;
    for (int s = 0; s <= DEPTH; s++) begin
      busy_o = busy_o | ctrl_q[s].valid;
    end
  end

  `BZF_ASSERT_INIT(lookahead_fits, DEPTH >= 4)
  `BZF_ASSERT_INIT(halves_match, HIGH_W == LOW_W)
  `BZF_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `BZF_ASSERT(
      copies_follow_pipeline,
      low_re_copy_q[0] == low_im_copy_q[SLICES-1] && high_re_copy_q[0] == high_im_copy_q[SLICES-1] && low_re_copy_q[0] == {ctrl_q[DEPTH-1].valid, ctrl_q[DEPTH-1].first} && high_re_copy_q[SLICES-1] == {ctrl_q[DEPTH].valid, ctrl_q[DEPTH].first, ctrl_q[DEPTH].last})
  `BZF_ASSERT(first_after_last, in_valid_i && ctrl_q[0].valid && !ctrl_q[0].last |-> !in_first_i)

endmodule
