// Pipelined adder tree over the lane products, one register per level.
module bzf_array_tree
  import bzf_cfg_pkg::*;
  import bzf_pkg::*;
  import bzf_array_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  arr_ctrl_t                ctrl_i,    // valid marks a tree-mode operand set
  input  lane_prods_t              prod_i,
  output arr_ctrl_t                ctrl_o,
  output logic signed [TREE_W-1:0] sum_re_o,
  output logic signed [TREE_W-1:0] sum_im_o
);

  `include "bzf_assert.svh"

  // LEVELS
  // Level k holds NUM_LANE >> k partial sums of PROD_W + k bits.
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned NODES = NUM_LANE >> level;
    localparam int unsigned SUM_W = PROD_W + level;

    arr_ctrl_t               ctrl_in;
    arr_ctrl_t               ctrl_q;
    logic signed [SUM_W-2:0] re_in   [2*NODES];
    logic signed [SUM_W-2:0] im_in   [2*NODES];
    logic signed [SUM_W-1:0] re_q    [  NODES];
    logic signed [SUM_W-1:0] im_q    [  NODES];

    if (level == 1) begin : g_leaves
      assign ctrl_in = ctrl_i;
      for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
        assign re_in[lane] = prod_i[lane].re;
        assign im_in[lane] = prod_i[lane].im;
      end
    end else begin : g_inner
      assign ctrl_in = g_level[level-1].ctrl_q;
      assign re_in   = g_level[level-1].re_q;
      assign im_in   = g_level[level-1].im_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q <= ctrl_in;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ctrl_in.valid) begin
        for (int unsigned node = 0; node < NODES; node++) begin
          re_q[node] <= SUM_W'(re_in[2*node]) + SUM_W'(re_in[2*node+1]);
          im_q[node] <= SUM_W'(im_in[2*node]) + SUM_W'(im_in[2*node+1]);
        end
      end
    end
  end

  assign ctrl_o   = g_level[TREE_LEVELS].ctrl_q;
  assign sum_re_o = g_level[TREE_LEVELS].re_q[0];
  assign sum_im_o = g_level[TREE_LEVELS].im_q[0];

  `BZF_ASSERT_INIT(a_tree_power_of_two, NUM_LANE == (1 << TREE_LEVELS) && TREE_LEVELS >= 1)
  `BZF_ASSERT(a_tree_leaves_known, ctrl_i.valid |-> !$isunknown(prod_i))

endmodule
