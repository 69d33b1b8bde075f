// Row sums, threshold products and compares of the dominance check, one row of A' a cycle.
module bzf_dom_eval
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_dom_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // A' rows
  input logic                           a_fire_i,
  input logic  [LAYER_W-1:0]            row_i,
  input krow_t                          data_i,
  input tvec_t                          tshift_i,
  input logic  [NUM_THR-1:0][THR_W-1:0] thr_i,     // of the subband of the rows

  // row results
  output logic                       cmp_valid_o,
  output logic        [ LAYER_W-1:0] cmp_row_o,
  output logic        [ROWSUM_W-1:0] cmp_rowsum_o,
  output logic signed [  MANT_W-1:0] cmp_diag_mant_o,
  output logic        [  DIST_W-1:0] cmp_spread_o,
  output logic                       row_ge_one_o,
  output logic        [ NUM_THR-1:0] row_ge_thr_o
);

  `include "bzf_assert.svh"

  // INPUT STAGES
  // Rows are registered before the smallest shift is formed, and that minimum is registered
  // before the distances, because the minimum over the row's shifts does not fit behind
  // the port or ahead of the subtract. The shifts are the same for every row of a subband.
  logic                      in_valid_q;
  logic        [LAYER_W-1:0] in_row_q;
  krow_t                     in_data_q;
  tvec_t                     in_tshift_q;
  logic                      min_valid_q;
  logic        [LAYER_W-1:0] min_row_q;
  krow_t                     min_data_q;
  tvec_t                     min_tshift_q;
  tshift_t                   t_min_q;
  logic                      p0_valid_q;
  logic        [LAYER_W-1:0] p0_row_q;
  logic signed [ MANT_W-1:0] p0_diag_q;
  logic        [  MAG_W-1:0] p0_mag_q     [NUM_LAYER];
  logic        [ DIST_W-1:0] p0_dist_q    [NUM_LAYER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      min_valid_q <= 1'b0;
      p0_valid_q  <= 1'b0;
    end else begin
      in_valid_q  <= a_fire_i;
      min_valid_q <= in_valid_q;
      p0_valid_q  <= min_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire_i) begin
      in_row_q    <= row_i;
      in_data_q   <= data_i;
      in_tshift_q <= tshift_i;
    end
    if (in_valid_q) begin
      min_row_q    <= in_row_q;
      min_data_q   <= in_data_q;
      min_tshift_q <= in_tshift_q;
      t_min_q      <= min_shift(in_tshift_q);
    end
    if (min_valid_q) begin
      p0_row_q  <= min_row_q;
      p0_diag_q <= min_data_q[min_row_q].re;
      for (int unsigned col = 0; col < NUM_LAYER; col++) begin
        p0_mag_q[col]  <= abs_sum(min_data_q[col]);
        p0_dist_q[col] <= DIST_W'(min_tshift_q[col] - t_min_q);
      end
    end
  end

  // ROW SUM TREE
  // Level 0 holds the shifted magnitudes, with the diagonal term zeroed. The sums are kept
  // in a low part of LOW_W bits and a high part, each with its own carries, and joined in
  // a last stage, so no add spans the whole row sum.
  logic  [    CMP_STAGE:0] tree_valid_q;
  logic  [ TREE_LOW_W-1:0] tree_low_q      [   LEVELS+1] [NUM_LAYER];
  logic  [TREE_HIGH_W-1:0] tree_high_q     [   LEVELS+1] [NUM_LAYER];
  logic  [   ROWSUM_W-1:0] rowsum_joined_q;
  side_t                   side_q          [CMP_STAGE+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[CMP_STAGE-1:0], p0_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < NUM_LAYER; col++) begin
      automatic logic [TERM_W-1:0] term = TERM_W'(p0_mag_q[col]) << p0_dist_q[col];
      if (LAYER_W'(col) == p0_row_q) begin
        tree_low_q[0][col]  <= '0;
        tree_high_q[0][col] <= '0;
      end else begin
        tree_low_q[0][col]  <= TREE_LOW_W'(term[LOW_W-1:0]);
        tree_high_q[0][col] <= TREE_HIGH_W'(term >> LOW_W);
      end
    end
    side_q[0] <= '0;
    side_q[0].row <= p0_row_q;
    side_q[0].diag_mant <= p0_diag_q;
    side_q[0].nonpos <= (p0_diag_q <= 0);
    side_q[0].spread <= p0_dist_q[p0_row_q];

    rowsum_joined_q <= {
      (ROWSUM_W - LOW_W)'(tree_high_q[LEVELS][0]) + (ROWSUM_W - LOW_W)'(tree_low_q[LEVELS][0] >> LOW_W),
      tree_low_q[LEVELS][0][LOW_W-1:0]
    };
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    always_ff @(posedge clk_i) begin
      for (int unsigned idx = 0; idx < (NUM_LAYER >> level); idx++) begin
        tree_low_q[level][idx]  <= tree_low_q[level-1][2*idx] + tree_low_q[level-1][2*idx+1];
        tree_high_q[level][idx] <= tree_high_q[level-1][2*idx] + tree_high_q[level-1][2*idx+1];
      end
      for (int unsigned idx = (NUM_LAYER >> level); idx < NUM_LAYER; idx++) begin
        tree_low_q[level][idx]  <= '0;
        tree_high_q[level][idx] <= '0;
      end
    end
  end

  // Threshold products from 3-bit slices of A'_ii, summed over three stages, then the
  // shift by t_i - t_min, then a delay to meet the row sum.
  logic [THR_W+SLICE_W-1:0] thr_part_q[NUM_THR][SLICES];
  logic [POS_W-1:0] diag_copy[NUM_THR];

  // Every threshold reads its own copy of A'_ii, kept apart in synthesis, because one
  // register would drive the slices of all three products.
  for (genvar idx = 0; idx < NUM_THR; idx++) begin : g_diag_copy
    (* keep *) logic [POS_W-1:0] diag_copy_q;

    always_ff @(posedge clk_i) begin
      diag_copy_q <= p0_diag_q[POS_W-1:0];
    end

    assign diag_copy[idx] = diag_copy_q;
  end
  logic [THR_W+2*SLICE_W-1:0] thr_pair_q[NUM_THR] [3];
  logic [THR_W+4*SLICE_W-1:0] thr_low_q [NUM_THR];
  logic [THR_W+2*SLICE_W-1:0] thr_high_q[NUM_THR];

  for (genvar level = 1; level <= CMP_STAGE; level++) begin : g_side
    if (level == 1) begin : g_slices
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          for (int unsigned slice = 0; slice < SLICES; slice++) begin
            thr_part_q[idx][slice] <= (THR_W + SLICE_W)'(thr_i[idx]) * (THR_W + SLICE_W)'(
                SLICE_W'((SLICE_W * SLICES)'(diag_copy[idx]) >> (slice * SLICE_W)));
          end
        end
      end
    end else if (level == 2) begin : g_pairs
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          for (int unsigned pair = 0; pair < 3; pair++) begin
            thr_pair_q[idx][pair] <= (THR_W + 2 * SLICE_W)'(thr_part_q[idx][2*pair]) +
                                     ((THR_W + 2 * SLICE_W)'(thr_part_q[idx][2*pair+1]) << SLICE_W);
          end
        end
      end
    end else if (level == 3) begin : g_low
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          thr_low_q[idx]  <= (THR_W + 4 * SLICE_W)'(thr_pair_q[idx][0]) +
                             ((THR_W + 4 * SLICE_W)'(thr_pair_q[idx][1]) << (2 * SLICE_W));
          thr_high_q[idx] <= thr_pair_q[idx][2];
        end
      end
    end else if (level == 4) begin : g_sum
      always_ff @(posedge clk_i) begin
        side_q[level]      <= side_q[level-1];
        side_q[level].diag <= SCALED_W'(side_q[level-1].diag_mant[POS_W-1:0]);
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          side_q[level].thr_diag[idx] <= SCALED_W'(thr_low_q[idx]) +
                                         (SCALED_W'(thr_high_q[idx]) << (4 * SLICE_W));
        end
      end
    end else if (level == 5) begin : g_shift
      always_ff @(posedge clk_i) begin
        side_q[level]      <= side_q[level-1];
        side_q[level].diag <= side_q[level-1].diag << side_q[level-1].spread;
        for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
          side_q[level].thr_diag[idx] <= side_q[level-1].thr_diag[idx] << side_q[level-1].spread;
        end
      end
    end else begin : g_delay
      always_ff @(posedge clk_i) begin
        side_q[level] <= side_q[level-1];
      end
    end
  end

  // The row sum waits for the side values where the tree is shorter.
  logic [ROWSUM_W-1:0] rowsum_at_cmp;

  if (ROWSUM_DELAY == 0) begin : g_no_delay
    assign rowsum_at_cmp = rowsum_joined_q;
  end else begin : g_delay
    logic [ROWSUM_W-1:0] rowsum_delay_q[ROWSUM_DELAY];

    always_ff @(posedge clk_i) begin
      rowsum_delay_q[0] <= rowsum_joined_q;
      for (int unsigned stage = 1; stage < ROWSUM_DELAY; stage++) begin
        rowsum_delay_q[stage] <= rowsum_delay_q[stage-1];
      end
    end

    assign rowsum_at_cmp = rowsum_delay_q[ROWSUM_DELAY-1];
  end

  // ROW COMPARE
  side_t cmp_side;

  assign cmp_side        = side_q[CMP_STAGE];
  assign cmp_valid_o     = tree_valid_q[CMP_STAGE];
  assign cmp_row_o       = cmp_side.row;
  assign cmp_rowsum_o    = rowsum_at_cmp;
  assign cmp_diag_mant_o = cmp_side.diag_mant;
  assign cmp_spread_o    = cmp_side.spread;
  assign row_ge_one_o    = cmp_side.nonpos || (CMP_W'(rowsum_at_cmp) >= CMP_W'(cmp_side.diag));

  always_comb begin
    for (int unsigned idx = 0; idx < NUM_THR; idx++) begin
      row_ge_thr_o[idx] = cmp_side.nonpos ||
                          ({rowsum_at_cmp, 16'd0} >= CMP_W'(cmp_side.thr_diag[idx]));
    end
  end

  `BZF_ASSERT_INIT(a_levels, LEVELS >= 2 && (1 << LEVELS) == NUM_LAYER)
  `BZF_ASSERT_KNOWN(a_cmp_valid_known, cmp_valid_o)

endmodule
