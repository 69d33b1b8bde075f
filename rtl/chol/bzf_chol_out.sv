// Block scaling of X to 18-bit mantissas, one column per aux word.
module bzf_chol_out
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned W_W = 48
) (
  input logic clk_i,
  input logic rst_ni,

  // entries of X as the writeback stores them
  input logic                  clear_i,
  input logic                  x_we_i,
  input logic signed [W_W-1:0] x_re_i,
  input logic signed [W_W-1:0] x_im_i,

  input  logic                                 prep_i,       // fix the shift from the largest entry
  input  logic                                 load_i,       // scale the registered column
  input  logic signed [NUM_LAYER-1:0][W_W-1:0] column_re_i,
  input  logic signed [NUM_LAYER-1:0][W_W-1:0] column_im_i,
  output krow_t                                word_o
);

  `include "bzf_assert.svh"

  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned MAX_W = $clog2(W_W + 1);

  function automatic logic [MAX_W-1:0] bit_length(logic [W_W-1:0] value);
    logic [MAX_W-1:0] length;
    length = '0;
    for (int b = 0; b < W_W; b++) begin
      if (value[b]) begin
        length = MAX_W'(b + 1);
      end
    end
    return length;
  endfunction

  // Magnitude of an entry, with the negation as ~x + 1 and the carry of the
  // one found by a prefix tree of depth log2 W_W, because synthesis built the
  // plain negation as a ripple chain.
  function automatic logic [W_W-1:0] magnitude(logic signed [W_W-1:0] value);
    logic [W_W-1:0] inverted;
    logic [W_W-1:0] ones;  // bit b: inverted[b:0] is all ones
    inverted = ~value;
    ones = inverted;
    for (int span = 1; span < W_W; span = 2 * span) begin
      for (int b = W_W - 1; b >= span; b--) begin
        ones[b] = ones[b] & ones[b-span];
      end
    end
    return value[W_W-1] ? inverted ^ {ones[W_W-2:0], 1'b1} : value;
  endfunction

  // Increment by the round-up bit, with the runs of ones below each bit
  // found by a prefix tree.
  function automatic logic [MANT_W-1:0] increment(logic [MANT_W-1:0] value, logic up);
    logic [MANT_W-1:0] ones;  // bit b: value[b:0] is all ones
    ones = value;
    for (int span = 1; span < MANT_W; span = 2 * span) begin
      for (int b = MANT_W - 1; b >= span; b--) begin
        ones[b] = ones[b] & ones[b-span];
      end
    end
    return value ^ ({ones[MANT_W-2:0], 1'b1} & {MANT_W{up}});
  endfunction

  // Round to nearest with ties away from zero, saturating on the truncated
  // value so that the round-up bit needs only an 18-bit add.
  function automatic logic signed [MANT_W-1:0] to_mant(logic signed [W_W-1:0] value,
                                                       logic [MAX_W-1:0] shift);
    logic signed [  W_W:0] cut;
    logic signed [W_W-1:0] floor;
    logic signed [W_W-1:0] below;
    logic signed [W_W-1:0] top;
    logic                  up;
    cut   = $signed({value, 1'b0}) >>> shift;
    floor = W_W'(cut >>> 1);
    below = value & ((W_W'(1) <<< (shift - MAX_W'(1))) - W_W'(1));
    up    = cut[0] && !(value[W_W-1] && (below == '0));
    top   = W_W'((1 << (MANT_W - 1)) - 1);
    if (floor >= top) begin
      return MANT_W'(top);
    end
    if (floor < -top) begin
      return MANT_W'(-top);
    end
    return increment(MANT_W'(floor), up);
  endfunction

  // LARGEST COMPONENT AND SHIFT
  // The magnitudes are ORed, which gives the bit length of the largest one.
  logic [  W_W-1:0] x_max_q;
  logic [MAX_W-1:0] max_length;
  logic [MAX_W-1:0] shift_q;

  assign max_length = bit_length(x_max_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_max_q <= '0;
      shift_q <= '0;
    end else begin
      if (clear_i) begin
        x_max_q <= '0;
      end else if (x_we_i) begin
        x_max_q <= x_max_q | magnitude(x_re_i) | magnitude(x_im_i);
      end
      if (prep_i) begin
        shift_q <= (max_length > MAX_W'(MANT_W - 1)) ? max_length - MAX_W'(MANT_W - 1) : '0;
      end
    end
  end

  // COLUMN SCALING
  // The column is registered before its scaling.
  logic signed [W_W-1:0] column_re_q[K];
  logic signed [W_W-1:0] column_im_q[K];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < K; i++) begin
      column_re_q[i] <= column_re_i[i];
      column_im_q[i] <= column_im_i[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_o <= '0;
    end else if (load_i) begin
      for (int i = 0; i < K; i++) begin
        word_o[i].re <= to_mant(column_re_q[i], shift_q);
        word_o[i].im <= to_mant(column_im_q[i], shift_q);
      end
    end
  end

  `BZF_ASSERT(prep_not_with_load, !(prep_i && load_i))

endmodule
