// Working storage of the exact path with the operand selection for the MAC lanes.
module bzf_chol_store
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned LANES = 8,
  parameter int unsigned W_W = 48,
  parameter int unsigned L_W = 32,
  localparam int unsigned IDX_W = LAYER_W,
  localparam int unsigned CHUNK_W = (NUM_LAYER > LANES) ? $clog2(NUM_LAYER / LANES) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // A' rows from the aux area
  input logic              a_we_i,
  input logic  [IDX_W-1:0] a_row_i,
  input krow_t             a_data_i,

  // lane operands of one issue
  input logic [LANES-1:0] op_inverse_i,  // one copy per lane
  input logic [LANES-1:0][NUM_LAYER-1:0] op_bcast_i,  // one-hot broadcast row, per lane
  input logic [IDX_W-1:0] op_row_i,
  input logic [IDX_W-1:0] op_col_i,
  input logic [CHUNK_W-1:0] op_chunk_i,
  output logic signed [LANES-1:0][W_W-1:0] lane_a_re_o,
  output logic signed [LANES-1:0][W_W-1:0] lane_a_im_o,
  output logic signed [LANES-1:0][L_W-1:0] lane_b_re_o,
  output logic signed [LANES-1:0][L_W-1:0] lane_b_im_o,

  // U entry for the L scaling
  input  logic        [IDX_W-1:0] u_row_i,
  input  logic        [IDX_W-1:0] u_col_i,
  output logic signed [  L_W-1:0] u_re_o,
  output logic signed [  L_W-1:0] u_im_o,

  // A' entry for the writeback
  input  logic        [ IDX_W-1:0] base_row_i,
  input  logic        [ IDX_W-1:0] base_col_i,
  output cplx18_t                  base_o,
  input  logic        [ IDX_W-1:0] diag_row_i,
  output logic signed [MANT_W-1:0] diag_o,

  // U in the factorization, X in the inverse
  input logic                    w_we_i,
  input logic                    w_mirror_i,
  input logic        [IDX_W-1:0] w_row_i,
  input logic        [IDX_W-1:0] w_col_i,
  input logic signed [  W_W-1:0] w_re_i,
  input logic signed [  W_W-1:0] w_im_i,

  input logic                    l_we_i,
  input logic        [IDX_W-1:0] l_row_i,
  input logic        [IDX_W-1:0] l_col_i,
  input logic signed [  L_W-1:0] l_re_i,
  input logic signed [  L_W-1:0] l_im_i,

  // one column of X for the aux write
  input  logic        [    IDX_W-1:0]          out_col_i,
  output logic signed [NUM_LAYER-1:0][W_W-1:0] out_re_o,
  output logic signed [NUM_LAYER-1:0][W_W-1:0] out_im_o
);

  `include "bzf_assert.svh"

  localparam int unsigned K = NUM_LAYER;

  // STORAGE
  // Flops, because the lanes read eight entries of a row or a column each
  // cycle and the writeback stores an entry and its mirror together.
  //   a_q  A' as read, 18-bit integers. The datapath works on a = A' 2^-17.
  //   w_q  U = L D in Q1.30 of a (strict lower half) during the factorization,
  //        then X (both halves) in 48-bit fixed point whose scale puts the
  //        largest 1/d_j in [2^23, 2^24).
  //   l_q  unit lower factor L in Q10.22 (strict lower half).
  cplx18_t               a_q   [K][K];
  logic signed [W_W-1:0] w_re_q[K][K];
  logic signed [W_W-1:0] w_im_q[K][K];
  logic signed [L_W-1:0] l_re_q[K][K];
  logic signed [L_W-1:0] l_im_q[K][K];

  always_ff @(posedge clk_i) begin
    if (a_we_i) begin
      for (int c = 0; c < K; c++) begin
        a_q[a_row_i][c] <= a_data_i[c];
      end
    end
    if (w_we_i) begin
      w_re_q[w_row_i][w_col_i] <= w_re_i;
      w_im_q[w_row_i][w_col_i] <= w_im_i;
      if (w_mirror_i) begin
        w_re_q[w_col_i][w_row_i] <= w_re_i;
        w_im_q[w_col_i][w_row_i] <= -w_im_i;
      end
    end
    if (l_we_i) begin
      l_re_q[l_row_i][l_col_i] <= l_re_i;
      l_im_q[l_row_i][l_col_i] <= l_im_i;
    end
  end

  // LANE OPERANDS
  // Factorization: a = conj(L[j][k]) and b = U[i][k] for k < j, with L[i][k]
  // in place of L[j][k] for the partial pivot of row i.
  // Inverse: a = X[i][k] and b = L[k][j] for k > j.
  // The chunk is decoded, so that every lane reads its entry at a constant
  // index.
  localparam int unsigned CHUNKS = K / LANES;

  // The negation of conj(L) is ~x + 1, with the carry of the one found by a
  // prefix tree, because synthesis built the plain negation as a ripple chain
  // behind the lane selects.
  function automatic logic [W_W-1:0] negate(logic [W_W-1:0] value);
    logic [W_W-1:0] inverted;
    logic [W_W-1:0] ones;  // bit b: inverted[b:0] is all ones
    inverted = ~value;
    ones = inverted;
    for (int span = 1; span < W_W; span = 2 * span) begin
      for (int b = W_W - 1; b >= span; b--) begin
        ones[b] = ones[b] & ones[b-span];
      end
    end
    return inverted ^ {ones[W_W-2:0], 1'b1};
  endfunction

  // broadcast row of L, one-hot select
  logic signed [L_W-1:0] bcast_re[LANES][CHUNKS];
  logic signed [L_W-1:0] bcast_im[LANES][CHUNKS];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < CHUNKS; c++) begin
        bcast_re[l][c] = '0;
        bcast_im[l][c] = '0;
        for (int r = 0; r < K; r++) begin
          bcast_re[l][c] |= l_re_q[r][c*LANES+l] & {L_W{op_bcast_i[l][r]}};
          bcast_im[l][c] |= l_im_q[r][c*LANES+l] & {L_W{op_bcast_i[l][r]}};
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_a_re_o[l] = '0;
      lane_a_im_o[l] = '0;
      lane_b_re_o[l] = '0;
      lane_b_im_o[l] = '0;
      for (int c = 0; c < CHUNKS; c++) begin
        if (op_chunk_i == CHUNK_W'(c)) begin
          if (op_inverse_i[l]) begin
            if (c * LANES + l > int'(op_col_i)) begin
              lane_a_re_o[l] = w_re_q[op_row_i][c*LANES+l];
              lane_a_im_o[l] = w_im_q[op_row_i][c*LANES+l];
              lane_b_re_o[l] = l_re_q[c*LANES+l][op_col_i];
              lane_b_im_o[l] = l_im_q[c*LANES+l][op_col_i];
            end
          end else if (c * LANES + l < int'(op_col_i)) begin
            lane_a_re_o[l] = W_W'(bcast_re[l][c]);
            lane_a_im_o[l] = negate(W_W'(bcast_im[l][c]));
            lane_b_re_o[l] = L_W'(w_re_q[op_row_i][c*LANES+l]);
            lane_b_im_o[l] = L_W'(w_im_q[op_row_i][c*LANES+l]);
          end
        end
      end
    end
  end

  // READ PORTS
  assign base_o = a_q[base_row_i][base_col_i];
  assign diag_o = a_q[diag_row_i][diag_row_i].re;
  assign u_re_o = L_W'(w_re_q[u_row_i][u_col_i]);
  assign u_im_o = L_W'(w_im_q[u_row_i][u_col_i]);

  always_comb begin
    for (int i = 0; i < K; i++) begin
      out_re_o[i] = w_re_q[i][out_col_i];
      out_im_o[i] = w_im_q[i][out_col_i];
    end
  end

  `BZF_ASSERT_INIT(layers_fill_lanes, (K % LANES) == 0)
  `BZF_ASSERT(chunk_in_range, 32'(op_chunk_i) < CHUNKS)
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    `BZF_ASSERT(bcast_onehot, $onehot(op_bcast_i[l]))
  end
  `BZF_ASSERT_KNOWN(w_we_known, w_we_i)
  `BZF_ASSERT_KNOWN(l_we_known, l_we_i)

endmodule
