// Pipelined carry-save tree over the lane products, one register per level.
module bzf_array_tree
  import bzf_cfg_pkg::*;
  import bzf_pkg::*;
  import bzf_array_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  arr_ctrl_t                ctrl_i,      // valid marks a tree-mode operand set
  input  lane_prods_t              prod_i,
  output arr_ctrl_t                ctrl_o,
  output logic                     first_re_o,  // copies of ctrl_o.first, one per accumulator
  output logic                     first_im_o,
  output logic signed [TREE_W-1:0] sum_re_o,
  output logic signed [TREE_W-1:0] sum_im_o
);

  `include "bzf_assert.svh"

  // Every node is a pair of words whose sum is the partial sum, so the levels
  // have no carry chain. Level 1 pairs two products as they are, and each later
  // level compresses the four words of two nodes into two. All words are TREE_W
  // wide, which holds the full sum, so the wrap of a word never shows. The pair
  // at the root is added in two steps of half the width each.
  localparam int unsigned LOW_W = TREE_W / 2;
  localparam int unsigned HIGH_W = TREE_W - LOW_W;

  typedef logic [TREE_W-1:0] word_t;

  typedef struct packed {
    word_t value;
    word_t carry;
  } pair_t;

  function automatic pair_t compress(pair_t first, pair_t second);
    word_t partial;
    word_t carry;
    pair_t out;
    partial = first.value ^ first.carry ^ second.value;
    carry     = ((first.value & first.carry) | (first.value & second.value) |
                 (first.carry & second.value)) << 1;
    out.value = partial ^ carry ^ second.carry;
    out.carry = ((partial & carry) | (partial & second.carry) | (carry & second.carry)) << 1;
    return out;
  endfunction

  // LEVELS
  // Level k holds NUM_LANE >> k pairs.
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned NODES = NUM_LANE >> level;

    arr_ctrl_t ctrl_in;
    arr_ctrl_t ctrl_q;
    pair_t     re_q    [NODES];
    pair_t     im_q    [NODES];

    if (level == 1) begin : g_leaves
      assign ctrl_in = ctrl_i;

      always_ff @(posedge clk_i) begin
        if (ctrl_in.valid) begin
          for (int unsigned node = 0; node < NODES; node++) begin
            re_q[node] <= '{
                value: TREE_W'(prod_i[2*node].re),
                carry: TREE_W'(prod_i[2*node+1].re)
            };
            im_q[node] <= '{
                value: TREE_W'(prod_i[2*node].im),
                carry: TREE_W'(prod_i[2*node+1].im)
            };
          end
        end
      end
    end else begin : g_inner
      assign ctrl_in = g_level[level-1].ctrl_q;

      always_ff @(posedge clk_i) begin
        if (ctrl_in.valid) begin
          for (int unsigned node = 0; node < NODES; node++) begin
            re_q[node] <= compress(g_level[level-1].re_q[2*node], g_level[level-1].re_q[2*node+1]);
            im_q[node] <= compress(g_level[level-1].im_q[2*node], g_level[level-1].im_q[2*node+1]);
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q <= ctrl_in;
      end
    end
  end

  // ROOT ADD
  pair_t                  root_re;
  pair_t                  root_im;
  arr_ctrl_t              low_ctrl_q;
  arr_ctrl_t              sum_ctrl_q;
  logic      [   LOW_W:0] low_re;
  logic      [   LOW_W:0] low_im;
  logic      [ LOW_W-1:0] low_re_q;
  logic      [ LOW_W-1:0] low_im_q;
  logic                   carry_re_q;
  logic                   carry_im_q;
  logic      [HIGH_W-1:0] high_sum_re_q;
  logic      [HIGH_W-1:0] high_carry_re_q;
  logic      [HIGH_W-1:0] high_sum_im_q;
  logic      [HIGH_W-1:0] high_carry_im_q;
  word_t                  sum_re_q;
  word_t                  sum_im_q;

  // Each accumulator masks its whole sum with first, so each takes a copy of its own, kept
  // apart in synthesis, and sum_ctrl_q.first only feeds the output control.
  (* keep *)logic                   first_re_q;
  (* keep *)logic                   first_im_q;

  assign root_re = g_level[TREE_LEVELS].re_q[0];
  assign root_im = g_level[TREE_LEVELS].im_q[0];
  assign low_re  = (LOW_W + 1)'(root_re.value[LOW_W-1:0]) + (LOW_W + 1)'(root_re.carry[LOW_W-1:0]);
  assign low_im  = (LOW_W + 1)'(root_im.value[LOW_W-1:0]) + (LOW_W + 1)'(root_im.carry[LOW_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_ctrl_q <= '0;
      sum_ctrl_q <= '0;
      first_re_q <= 1'b0;
      first_im_q <= 1'b0;
    end else begin
      low_ctrl_q <= g_level[TREE_LEVELS].ctrl_q;
      sum_ctrl_q <= low_ctrl_q;
      first_re_q <= low_ctrl_q.first;
      first_im_q <= low_ctrl_q.first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_level[TREE_LEVELS].ctrl_q.valid) begin
      low_re_q        <= low_re[LOW_W-1:0];
      low_im_q        <= low_im[LOW_W-1:0];
      carry_re_q      <= low_re[LOW_W];
      carry_im_q      <= low_im[LOW_W];
      high_sum_re_q   <= root_re.value[TREE_W-1:LOW_W];
      high_carry_re_q <= root_re.carry[TREE_W-1:LOW_W];
      high_sum_im_q   <= root_im.value[TREE_W-1:LOW_W];
      high_carry_im_q <= root_im.carry[TREE_W-1:LOW_W];
    end
    if (low_ctrl_q.valid) begin
      sum_re_q <= {high_sum_re_q + high_carry_re_q + HIGH_W'(carry_re_q), low_re_q};
      sum_im_q <= {high_sum_im_q + high_carry_im_q + HIGH_W'(carry_im_q), low_im_q};
    end
  end

  assign ctrl_o     = sum_ctrl_q;
  assign first_re_o = first_re_q;
  assign first_im_o = first_im_q;
  assign sum_re_o   = sum_re_q;
  assign sum_im_o   = sum_im_q;

  `BZF_ASSERT_INIT(a_tree_power_of_two, NUM_LANE == (1 << TREE_LEVELS) && TREE_LEVELS >= 1)
  `BZF_ASSERT(a_tree_leaves_known, ctrl_i.valid |-> !$isunknown(prod_i))
  `BZF_ASSERT(a_tree_root_known, low_ctrl_q.valid |-> !$isunknown({high_sum_re_q, low_re_q}))
  `BZF_ASSERT(a_tree_first_copies,
              (first_re_q === sum_ctrl_q.first) && (first_im_q === sum_ctrl_q.first))

endmodule
