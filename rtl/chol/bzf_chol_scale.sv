// Scaling of one column of U into L once the reciprocal of its pivot is known.
module bzf_chol_scale
  import bzf_pkg::*;
  import bzf_chol_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter  int unsigned L_W   = 32,
  parameter  int unsigned RM_W  = 33,
  localparam int unsigned IDX_W = LAYER_W
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                          start_i,
  input logic        [      IDX_W-1:0] col_i,
  input logic        [        IDX_W:0] written_i,  // rows of this column of U stored so far
  input logic        [       RM_W-1:0] r_mant_i,   // 1/d of col_i, taken at start_i
  input logic signed [RECIP_EXP_W-1:0] r_exp_i,

  output logic        [IDX_W-1:0] u_row_o,
  output logic        [IDX_W-1:0] u_col_o,
  input  logic signed [  L_W-1:0] u_re_i,
  input  logic signed [  L_W-1:0] u_im_i,

  output logic                    l_we_o,
  output logic        [IDX_W-1:0] l_row_o,
  output logic        [IDX_W-1:0] l_col_o,
  output logic signed [  L_W-1:0] l_re_o,
  output logic signed [  L_W-1:0] l_im_o,
  output logic                    busy_o
);

  `include "bzf_assert.svh"

  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned LATENCY = CHOL_MUL_LATENCY + 1;  // read to rounded, before l_we_o
  localparam int unsigned PROD_W = L_W + RM_W + 1;
  localparam int unsigned U_FRAC = 30;
  localparam int unsigned L_FRAC = CHOL_PROD_FRAC;
  localparam int unsigned RSH_W = 7;

  // Rows are scaled in order from j+1, because column j+1 waits only for rows j+1 and
  // j+2. A row is read only after the writeback has stored it, and the rows
  // of a column are stored in order.
  logic             active_q;
  logic [IDX_W-1:0] row_q;
  logic [IDX_W-1:0] col_q;
  logic             read;
  logic             valid_q   [LATENCY+1];
  logic [IDX_W-1:0] pipe_row_q[LATENCY+1];

  assign read    = active_q && (written_i >= (IDX_W + 1)'(row_q - col_q));
  assign u_row_o = row_q;
  assign u_col_o = col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      row_q    <= '0;
      col_q    <= '0;
      for (int s = 0; s <= LATENCY; s++) begin
        valid_q[s]    <= 1'b0;
        pipe_row_q[s] <= '0;
      end
      l_we_o  <= 1'b0;
      l_row_o <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        col_q    <= col_i;
        row_q    <= col_i + IDX_W'(1);
      end else if (read) begin
        row_q <= row_q + IDX_W'(1);
        if (row_q == IDX_W'(K - 1)) begin
          active_q <= 1'b0;
        end
      end
      valid_q[0]    <= read;
      pipe_row_q[0] <= row_q;
      for (int s = 1; s <= LATENCY; s++) begin
        valid_q[s]    <= valid_q[s-1];
        pipe_row_q[s] <= pipe_row_q[s-1];
      end
      l_we_o  <= valid_q[LATENCY];
      l_row_o <= pipe_row_q[LATENCY];
    end
  end

  // PRODUCT AND ROUNDING
  // L in Q10.22 is U in Q1.30 times r = mant 2^exp.
  logic signed [PROD_W-1:0] scaled_re;
  logic signed [PROD_W-1:0] scaled_im;
  logic        [ RSH_W-1:0] shift_new;
  logic        [PROD_W-1:0] below_mask_q;  // product bits below the half bit

  // Each multiplier and each shifter reads copies of its own, kept apart in
  // synthesis, and every multiplier operand is held twice to share out its
  // partial products. A single register drove some seventy gates.
  localparam int unsigned COPIES = 2;

  typedef logic [COPIES-1:0][RM_W-1:0] mant_copies_t;
  typedef logic [COPIES-1:0][RM_W:0] mant_signed_t;
  typedef logic signed [COPIES-1:0][L_W-1:0] u_copies_t;

  (* keep *) mant_copies_t r_mant_re_q;
  (* keep *) mant_copies_t r_mant_im_q;
  (* keep *) u_copies_t u_re_q;
  (* keep *) u_copies_t u_im_q;
  (* keep *) logic [RSH_W-1:0] shift_re_q;
  (* keep *) logic [RSH_W-1:0] shift_im_q;

  // Round to nearest, ties away from zero, then saturate, over two cycles.
  // The first shifts the product and notes whether the bits below the half
  // are zero, the second checks the range by bit reductions and adds the
  // round-up bit.
  typedef struct packed {
    logic signed [PROD_W:0] cut;         // product 2^-(drop-1), the half bit at the bottom
    logic                   below_zero;
  } cut_t;

  // The mask of the bits below the half is decoded at the start of the
  // column, to keep it out of this cycle.
  function automatic cut_t shift_product(logic signed [PROD_W-1:0] x, logic [RSH_W-1:0] drop,
                                         logic [PROD_W-1:0] below_mask);
    return '{cut: $signed({x, 1'b0}) >>> drop, below_zero: ((x & below_mask) == '0)};
  endfunction

  // Increment by the round-up bit. A bit flips where every bit below it is
  // set, and those runs of ones are found by a prefix tree of depth log2 L_W,
  // because synthesis built the plain increment as a ripple chain.
  function automatic logic [L_W-1:0] increment(logic [L_W-1:0] value, logic up);
    logic [L_W-1:0] ones;  // bit b: value[b:0] is all ones
    ones = value;
    for (int span = 1; span < L_W; span = 2 * span) begin
      for (int b = L_W - 1; b >= span; b--) begin
        ones[b] = ones[b] & ones[b-span];
      end
    end
    return value ^ ({ones[L_W-2:0], 1'b1} & {L_W{up}});
  endfunction

  function automatic logic signed [L_W-1:0] round_saturate(cut_t x);
    logic signed [PROD_W-1:0] floor;
    logic signed [PROD_W-1:0] above;
    logic        [   L_W-2:0] low;
    logic                     negative;
    logic                     up;
    floor    = PROD_W'(x.cut >>> 1);
    above    = floor >>> (L_W - 1);
    low      = floor[L_W-2:0];
    negative = x.cut[PROD_W];
    up       = x.cut[0] && !(negative && x.below_zero);
    if (!negative && ((above != '0) || (low == '1))) begin
      return {1'b0, {(L_W - 1) {1'b1}}};
    end
    if (negative && ((above != '1) || (low == '0))) begin
      return {1'b1, {(L_W - 2) {1'b0}}, 1'b1};
    end
    return increment(L_W'(floor), up);
  endfunction

  // The multipliers take the mantissa as a positive signed operand.
  mant_signed_t mant_re;
  mant_signed_t mant_im;

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      mant_re[c] = {1'b0, r_mant_re_q[c]};
      mant_im[c] = {1'b0, r_mant_im_q[c]};
    end
  end

  always_ff @(posedge clk_i) begin
    u_re_q <= {COPIES{u_re_i}};
    u_im_q <= {COPIES{u_im_i}};
  end

  bzf_chol_mul #(
      .A_W     (L_W),
      .B_W     (RM_W + 1),
      .A_COPIES(COPIES),
      .B_COPIES(COPIES)
  ) u_mul_re (
    .clk_i(clk_i),
    .a_i  (u_re_q),
    .b_i  (mant_re),
    .p_o  (scaled_re)
  );

  bzf_chol_mul #(
      .A_W     (L_W),
      .B_W     (RM_W + 1),
      .A_COPIES(COPIES),
      .B_COPIES(COPIES)
  ) u_mul_im (
    .clk_i(clk_i),
    .a_i  (u_im_q),
    .b_i  (mant_im),
    .p_o  (scaled_im)
  );

  assign shift_new = RSH_W'(signed'(RECIP_EXP_W'(U_FRAC - L_FRAC)) - r_exp_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_mant_re_q  <= '0;
      r_mant_im_q  <= '0;
      shift_re_q   <= '0;
      shift_im_q   <= '0;
      below_mask_q <= '0;
    end else if (start_i) begin
      r_mant_re_q  <= {COPIES{r_mant_i}};
      r_mant_im_q  <= {COPIES{r_mant_i}};
      shift_re_q   <= shift_new;
      shift_im_q   <= shift_new;
      below_mask_q <= (PROD_W'(1) <<< (shift_new - RSH_W'(1))) - PROD_W'(1);
    end
  end

  cut_t cut_re_q;
  cut_t cut_im_q;

  always_ff @(posedge clk_i) begin
    cut_re_q <= shift_product(scaled_re, shift_re_q, below_mask_q);
    cut_im_q <= shift_product(scaled_im, shift_im_q, below_mask_q);
    l_re_o   <= round_saturate(cut_re_q);
    l_im_o   <= round_saturate(cut_im_q);
  end

  assign l_col_o = col_q;

  always_comb begin
    busy_o = active_q || l_we_o;
    for (int s = 0; s <= LATENCY; s++) begin
      busy_o = busy_o || valid_q[s];
    end
  end

  `BZF_ASSERT(start_when_idle, start_i |-> !busy_o)
  `BZF_ASSERT(reads_stored_rows, read |-> row_q > col_q)
  `BZF_ASSERT(shift_in_range,
              valid_q[LATENCY] |-> shift_re_q > RSH_W'(0) && shift_re_q < RSH_W'(64))

endmodule
