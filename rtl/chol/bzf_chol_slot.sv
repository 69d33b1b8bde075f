// One subband slot of the exact path: sequencer, working storage, pivots and output.
module bzf_chol_slot
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_chol_pkg::*;
#(
  parameter int unsigned LANES = 8,
  parameter int unsigned W_W = 48,
  parameter int unsigned L_W = 32,
  parameter int unsigned RM_W = 33,
  localparam int unsigned IDX_W = LAYER_W,
  localparam int unsigned CHUNKS = NUM_LAYER / LANES,
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // subband
  input  logic start_i,
  input  sb_t  start_sb_i,
  output logic idle_o,
  output logic done_req_o,
  input  logic done_ack_i,
  output sb_t  done_sb_o,
  output logic done_singular_o,

  // aux area
  output logic              aux_req_o,
  output logic              aux_we_o,
  output logic  [IDX_W-1:0] aux_word_o,
  output krow_t             aux_data_o,
  input  logic              aux_gnt_i,
  input  logic              aux_rvalid_i,
  input  krow_t             aux_rdata_i,

  // reciprocal unit
  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  // MAC issue
  output logic                             issue_req_o,
  input  logic                             issue_gnt_i,
  output logic                             issue_first_o,
  output logic                             issue_last_o,
  output logic                             issue_inverse_o,
  output logic                             issue_partial_o,
  output logic        [IDX_W-1:0]          issue_row_o,
  output logic        [IDX_W-1:0]          issue_col_o,
  output logic signed [LANES-1:0][W_W-1:0] lane_a_re_o,
  output logic signed [LANES-1:0][W_W-1:0] lane_a_im_o,
  output logic signed [LANES-1:0][L_W-1:0] lane_b_re_o,
  output logic signed [LANES-1:0][L_W-1:0] lane_b_im_o,

  // writeback lookups
  input logic [IDX_W-1:0] ahead_col_i,  // column of the lookup two cycles on
  input logic look_partial_i,  // the lookup reads row i against itself
  input logic [IDX_W-1:0] look_row_i,
  input logic [IDX_W-1:0] look_col_i,
  output cplx18_t look_base_o,
  input logic [IDX_W-1:0] look_diag_row_i,
  output logic signed [MANT_W-1:0] look_diag_o,
  output logic [RM_W+CHOL_PROD_FRAC-1:0] look_r_fix_o,  // 1/d_col with the product fraction

  // writeback, already qualified by the slot
  input logic                     pivot_valid_i,
  input logic                     partial_valid_i,
  input logic signed [   L_W-1:0] pivot_i,
  input logic signed [MANT_W-1:0] pivot_diag_i,
  input logic                     w_we_i,
  input logic                     w_mirror_i,
  input logic        [ IDX_W-1:0] w_row_i,
  input logic        [ IDX_W-1:0] w_col_i,
  input logic signed [   W_W-1:0] w_re_i,
  input logic signed [   W_W-1:0] w_im_i,
  input logic                     w_saturated_i,    // a result was clipped to its format
  input logic                     s1_done_i         // a dot product left the writeback
);

  `include "bzf_assert.svh"

  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned PEND_W = 6;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PIVOT,
    ST_PIVOT_WAIT,
    ST_COLUMN,
    ST_NEXT_WAIT,
    ST_INV_PREP,
    ST_INV_DIAG,
    ST_INV_ROWS,
    ST_INV_DRAIN,
    ST_INV_FINAL,
    ST_OUT_PREP,
    ST_OUT_LOAD,
    ST_OUT_WRITE,
    ST_DONE
  } state_e;

  state_e state_q;
  sb_t sb_q;
  logic singular_q;
  logic [IDX_W:0] req_word_q;
  logic [IDX_W:0] recv_word_q;
  logic [IDX_W-1:0] col_q;
  logic [IDX_W-1:0] row_q;
  logic [CHUNK_W-1:0] chunk_q;
  logic [PEND_W-1:0] pending_q;  // issued dot products not yet written back
  logic partial_q;  // the partial pivot of row j+1 goes first
  logic [K-1:0] r_known;
  logic [RM_W-1:0] col_r_mant;
  logic signed [RECIP_EXP_W-1:0] col_r_exp;
  krow_t out_word;
  logic singular_seen_q;
  logic saturated_q;  // a result of this subband was clipped
  logic [IDX_W:0] l_rows_q;  // rows of L written by the current scaling
  logic [IDX_W:0] u_count_q[K];  // rows of U written per column
  logic diag_ready_q;  // X[j+1][j+1] is written

  // WRITEBACK INPUT STAGE
  // Every write input goes straight into a flop. Laid out alone, the slot
  // sees its inputs with a small minimum delay against a large clock tree
  // latency, and the hold buffers on an input that reached logic took the
  // setup slack of that path.
  logic wb_pivot_valid_q;
  logic wb_partial_valid_q;
  logic wb_we_q;
  logic wb_saturated_q;
  logic wb_done_q;
  logic signed [L_W-1:0] wb_pivot_q;
  logic signed [MANT_W-1:0] wb_pivot_diag_q;
  logic wb_mirror_q;
  logic [IDX_W-1:0] wb_row_q;
  logic [IDX_W-1:0] wb_col_q;
  logic signed [W_W-1:0] wb_re_q;
  logic signed [W_W-1:0] wb_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pivot_valid_q   <= 1'b0;
      wb_partial_valid_q <= 1'b0;
      wb_we_q            <= 1'b0;
      wb_saturated_q     <= 1'b0;
      wb_done_q          <= 1'b0;
    end else begin
      wb_pivot_valid_q   <= pivot_valid_i;
      wb_partial_valid_q <= partial_valid_i;
      wb_we_q            <= w_we_i;
      wb_saturated_q     <= w_saturated_i;
      wb_done_q          <= s1_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_pivot_q      <= pivot_i;
    wb_pivot_diag_q <= pivot_diag_i;
    wb_mirror_q     <= w_mirror_i;
    wb_row_q        <= w_row_i;
    wb_col_q        <= w_col_i;
    wb_re_q         <= w_re_i;
    wb_im_q         <= w_im_i;
  end

  logic pivot_done;
  logic [IDX_W-1:0] pivot_col;
  logic pivot_singular;
  logic [RM_W-1:0] pivot_r_mant;
  logic signed [RECIP_EXP_W-1:0] pivot_r_exp;
  logic signed [K-1:0][W_W-1:0] out_re;
  logic signed [K-1:0][W_W-1:0] out_im;
  logic [IDX_W-1:0] out_read_col;
  logic busy;
  logic drained;
  logic rows_ready;
  logic [IDX_W:0] rows_left;
  logic issue_fire;
  logic a_we;

  assign busy       = (pending_q != '0);

  // The last outstanding result is written to the store at the end of this
  // cycle, so an op issued next cycle already reads it.
  assign drained    = !busy || ((pending_q == PEND_W'(1)) && wb_done_q);
  assign issue_fire = issue_req_o && issue_gnt_i;
  assign a_we       = (state_q == ST_LOAD) && aux_rvalid_i;

  // L SCALING
  logic                    scale_start;
  logic                    scale_busy;
  logic        [IDX_W-1:0] scale_row;
  logic        [IDX_W-1:0] scale_col;
  logic signed [  L_W-1:0] u_re;
  logic signed [  L_W-1:0] u_im;
  logic                    l_we;
  logic        [IDX_W-1:0] l_row;
  logic        [IDX_W-1:0] l_col;
  logic signed [  L_W-1:0] l_re;
  logic signed [  L_W-1:0] l_im;

  bzf_chol_scale #(
      .L_W (L_W),
      .RM_W(RM_W)
  ) u_scale (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (scale_start),
    .col_i    (col_q),
    .written_i(u_count_q[scale_col]),
    .r_mant_i (col_r_mant),
    .r_exp_i  (col_r_exp),
    .u_row_o  (scale_row),
    .u_col_o  (scale_col),
    .u_re_i   (u_re),
    .u_im_i   (u_im),
    .l_we_o   (l_we),
    .l_row_o  (l_row),
    .l_col_o  (l_col),
    .l_re_o   (l_re),
    .l_im_o   (l_im),
    .busy_o   (scale_busy)
  );

  // STORAGE
  logic [IDX_W-1:0] base_col;

  assign base_col = look_partial_i ? look_row_i : look_col_i;

  bzf_chol_store #(
      .LANES(LANES),
      .W_W  (W_W),
      .L_W  (L_W)
  ) u_store (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .a_we_i      (a_we),
    .a_row_i     (recv_word_q[IDX_W-1:0]),
    .a_data_i    (aux_rdata_i),
    .op_inverse_i(issue_inverse_o),
    .op_partial_i(issue_partial_o),
    .op_row_i    (row_q),
    .op_col_i    (col_q),
    .op_chunk_i  (chunk_q),
    .lane_a_re_o (lane_a_re_o),
    .lane_a_im_o (lane_a_im_o),
    .lane_b_re_o (lane_b_re_o),
    .lane_b_im_o (lane_b_im_o),
    .base_row_i  (look_row_i),
    .base_col_i  (base_col),
    .base_o      (look_base_o),
    .diag_row_i  (look_diag_row_i),
    .diag_o      (look_diag_o),
    .w_we_i      (wb_we_q),
    .w_mirror_i  (wb_mirror_q),
    .w_row_i     (wb_row_q),
    .w_col_i     (wb_col_q),
    .w_re_i      (wb_re_q),
    .w_im_i      (wb_im_q),
    .l_we_i      (l_we),
    .l_row_i     (l_row),
    .l_col_i     (l_col),
    .l_re_i      (l_re),
    .l_im_i      (l_im),
    .u_row_i     (scale_row),
    .u_col_i     (scale_col),
    .u_re_o      (u_re),
    .u_im_o      (u_im),
    .out_col_i   (out_read_col),
    .out_re_o    (out_re),
    .out_im_o    (out_im)
  );

  // PIVOT RECIPROCAL
  bzf_chol_pivot #(
      .D_W (L_W),
      .RM_W(RM_W)
  ) u_pivot (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .first_valid_i   (wb_pivot_valid_q),
    .partial_valid_i (wb_partial_valid_q),
    .pivot_i         (wb_pivot_q),
    .pivot_diag_i    (wb_pivot_diag_q),
    .u_valid_i       (wb_we_q && !wb_mirror_q && (wb_row_q == wb_col_q + IDX_W'(1))),
    .u_re_i          (L_W'(wb_re_q)),
    .u_im_i          (L_W'(wb_im_q)),
    .rcp_valid_o     (rcp_valid_o),
    .rcp_ready_i     (rcp_ready_i),
    .rcp_o           (rcp_o),
    .rcp_resp_valid_i(rcp_resp_valid_i),
    .rcp_resp_i      (rcp_resp_i),
    .done_o          (pivot_done),
    .done_col_o      (pivot_col),
    .singular_o      (pivot_singular),
    .r_mant_o        (pivot_r_mant),
    .r_exp_o         (pivot_r_exp)
  );

  // PIVOT RECIPROCALS
  bzf_chol_recips #(
      .RM_W(RM_W)
  ) u_recips (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (start_i),
    .pivot_done_i  (pivot_done),
    .pivot_col_i   (pivot_col),
    .pivot_r_mant_i(pivot_r_mant),
    .pivot_r_exp_i (pivot_r_exp),
    .known_o       (r_known),
    .col_i         (col_q),
    .col_mant_o    (col_r_mant),
    .col_exp_o     (col_r_exp),
    .ahead_col_i   (ahead_col_i),
    .fix_o         (look_r_fix_o)
  );

  // ISSUE ORDER
  // The factorization sums over k < j and the inverse over k > j, so each
  // op covers only the lane chunks that hold such k.
  function automatic logic [CHUNK_W-1:0] chunk_of(logic [IDX_W-1:0] index);
    return CHUNK_W'({1'b0, index} >> LANE_SHIFT);
  endfunction

  function automatic logic [CHUNK_W-1:0] inverse_first(logic [IDX_W-1:0] col);
    return (col == IDX_W'(K - 1)) ? CHUNK_W'(CHUNKS - 1) : chunk_of(col + IDX_W'(1));
  endfunction

  logic [CHUNK_W-1:0] chunk_first;
  logic [CHUNK_W-1:0] chunk_last;
  logic               issue_done;

  always_comb begin
    if (issue_inverse_o) begin
      chunk_first = inverse_first(col_q);
      chunk_last  = CHUNK_W'(CHUNKS - 1);
    end else begin
      chunk_first = '0;
      chunk_last  = (col_q == '0) ? '0 : chunk_of(col_q - IDX_W'(1));
    end
  end

  assign issue_inverse_o = (state_q == ST_INV_ROWS) || (state_q == ST_INV_DIAG);
  assign issue_partial_o = (state_q == ST_COLUMN) && partial_q;
  assign issue_first_o   = (chunk_q == chunk_first);
  assign issue_last_o    = (chunk_q == chunk_last);
  assign issue_row_o     = row_q;
  assign issue_col_o     = col_q;

  // Row j+1 of a column reads X[j+1][j+1], so it waits for the diagonal.
  always_comb begin
    case (state_q)
      ST_PIVOT, ST_COLUMN, ST_INV_DIAG: issue_req_o = 1'b1;
      ST_INV_ROWS: issue_req_o = (row_q != col_q + IDX_W'(1)) || diag_ready_q;
      default: issue_req_o = 1'b0;
    endcase
  end

  always_comb begin
    case (state_q)
      ST_COLUMN:   issue_done = issue_last_o && !partial_q && (row_q == IDX_W'(K - 1));
      ST_INV_ROWS: issue_done = issue_last_o && (row_q == col_q + IDX_W'(1));
      default:     issue_done = issue_last_o;
    endcase
  end

  // OUTPUT SCALING
  // The column after the word on offer is read every cycle, and the one after
  // that in the cycle of a grant, so that a granted word is followed by the
  // next at once.
  always_comb begin
    case (state_q)
      ST_OUT_LOAD, ST_OUT_WRITE: out_read_col = aux_gnt_i ? row_q + IDX_W'(2) : row_q + IDX_W'(1);
      default: out_read_col = row_q;
    endcase
  end

  bzf_chol_out #(
      .W_W(W_W)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (state_q == ST_INV_PREP),
    .x_we_i     (wb_we_q && wb_mirror_q),
    .x_re_i     (wb_re_q),
    .x_im_i     (wb_im_q),
    .prep_i     (state_q == ST_OUT_PREP),
    .load_i     ((state_q == ST_OUT_LOAD) || ((state_q == ST_OUT_WRITE) && aux_gnt_i)),
    .column_re_i(out_re),
    .column_im_i(out_im),
    .word_o     (out_word)
  );

  // SEQUENCER
  logic load_last;
  logic diag_written;
  logic clipped;

  assign load_last = aux_rvalid_i && (recv_word_q == (IDX_W + 1)'(K - 1));
  assign rows_left = (IDX_W + 1)'(K - 1) - (IDX_W + 1)'(col_q);
  assign rows_ready   = (u_count_q[col_q] == rows_left) &&
                        ((l_rows_q >= (IDX_W + 1)'(2)) || (l_rows_q == rows_left));
  assign scale_start  = (state_q == ST_PIVOT_WAIT) && r_known[col_q] && !singular_seen_q &&
                        !scale_busy && (col_q != IDX_W'(K - 1));
  assign diag_written = wb_we_q && wb_mirror_q && (wb_row_q == wb_col_q);
  assign clipped = saturated_q || wb_saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      sb_q            <= '0;
      singular_q      <= 1'b0;
      req_word_q      <= '0;
      recv_word_q     <= '0;
      col_q           <= '0;
      row_q           <= '0;
      chunk_q         <= '0;
      partial_q       <= 1'b0;
      singular_seen_q <= 1'b0;
      saturated_q     <= 1'b0;
      l_rows_q        <= '0;
      diag_ready_q    <= 1'b0;
    end else begin
      if (issue_fire) begin
        chunk_q <= issue_last_o ? chunk_first : chunk_q + CHUNK_W'(1);
      end
      if (diag_written) begin
        diag_ready_q <= 1'b1;
      end
      if (wb_saturated_q) begin
        saturated_q <= 1'b1;
      end
      if (pivot_done && pivot_singular) begin
        singular_seen_q <= 1'b1;
      end
      if (scale_start) begin
        l_rows_q <= '0;
      end else if (l_we) begin
        l_rows_q <= l_rows_q + 1'b1;
      end

      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            sb_q            <= start_sb_i;
            singular_q      <= 1'b0;
            singular_seen_q <= 1'b0;
            saturated_q     <= 1'b0;
            req_word_q      <= '0;
            recv_word_q     <= '0;
            state_q         <= ST_LOAD;
          end
        end

        // A' rows
        ST_LOAD: begin
          if (aux_gnt_i) begin
            req_word_q <= req_word_q + 1'b1;
          end
          if (aux_rvalid_i) begin
            recv_word_q <= recv_word_q + 1'b1;
          end
          if (load_last) begin
            col_q   <= '0;
            row_q   <= '0;
            chunk_q <= '0;
            state_q <= ST_PIVOT;
          end
        end

        // Factorization by columns. Only d_0 goes through the MAC. Every
        // later pivot is formed by the pivot unit from its partial sum, so
        // the rows of column j issue while 1/d_j is on its way.
        ST_PIVOT: begin
          if (issue_fire && issue_done) begin
            row_q     <= IDX_W'(1);
            partial_q <= 1'b1;
            chunk_q   <= '0;
            state_q   <= ST_COLUMN;
          end
        end
        ST_COLUMN: begin
          if (issue_fire && issue_last_o) begin
            if (partial_q) begin
              partial_q <= 1'b0;
            end else begin
              row_q <= row_q + IDX_W'(1);
            end
          end
          if (issue_fire && issue_done) begin
            state_q <= ST_PIVOT_WAIT;
          end
        end
        ST_PIVOT_WAIT: begin
          if (singular_seen_q) begin
            if (!busy && !scale_busy) begin
              singular_q <= 1'b1;
              state_q    <= ST_DONE;
            end
          end else if (r_known[col_q] && col_q == IDX_W'(K - 1)) begin
            if (!busy && !scale_busy) begin
              state_q <= ST_INV_PREP;
            end
          end else if (scale_start) begin
            state_q <= ST_NEXT_WAIT;
          end
        end
        ST_NEXT_WAIT: begin
          if (singular_seen_q) begin
            state_q <= ST_PIVOT_WAIT;
          end else if (rows_ready) begin
            col_q     <= col_q + IDX_W'(1);
            row_q     <= col_q + IDX_W'(2);
            partial_q <= (col_q != IDX_W'(K - 2));
            chunk_q   <= '0;
            state_q   <= (col_q == IDX_W'(K - 2)) ? ST_PIVOT_WAIT : ST_COLUMN;
          end
        end

        // Back substitution from the last column. The rows of a column
        // overlap the diagonal of the one before.
        ST_INV_PREP: begin
          col_q   <= IDX_W'(K - 1);
          row_q   <= IDX_W'(K - 1);
          chunk_q <= CHUNK_W'(CHUNKS - 1);
          state_q <= ST_INV_DIAG;
        end
        ST_INV_DIAG: begin
          if (issue_fire && issue_done) begin
            diag_ready_q <= 1'b0;
            if (col_q == '0) begin
              state_q <= ST_INV_FINAL;
            end else begin
              col_q   <= col_q - IDX_W'(1);
              row_q   <= IDX_W'(K - 1);
              chunk_q <= inverse_first(col_q - IDX_W'(1));
              state_q <= ST_INV_ROWS;
            end
          end
        end
        ST_INV_ROWS: begin
          if (issue_fire && issue_last_o) begin
            row_q <= row_q - IDX_W'(1);
          end
          if (issue_fire && issue_done) begin
            state_q <= ST_INV_DRAIN;
          end
        end
        ST_INV_DRAIN: begin
          if (drained) begin
            row_q   <= col_q;
            chunk_q <= inverse_first(col_q);
            state_q <= ST_INV_DIAG;
          end
        end
        // A clipped entry of U or X makes the whole inverse unusable, so the
        // subband is reported singular and nothing is written.
        ST_INV_FINAL: begin
          if (drained) begin
            row_q      <= '0;
            singular_q <= clipped;
            state_q    <= clipped ? ST_DONE : ST_OUT_PREP;
          end
        end

        // X to the aux area by columns
        ST_OUT_PREP: begin
          state_q <= ST_OUT_LOAD;
        end
        ST_OUT_LOAD: begin
          state_q <= ST_OUT_WRITE;
        end
        ST_OUT_WRITE: begin
          if (aux_gnt_i) begin
            row_q <= row_q + IDX_W'(1);
            if (row_q == IDX_W'(K - 1)) begin
              state_q <= ST_DONE;
            end
          end
        end
        ST_DONE: begin
          if (done_ack_i) begin
            state_q <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // OUTSTANDING WORK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int j = 0; j < K; j++) begin
        u_count_q[j] <= '0;
      end
    end else begin
      pending_q <= pending_q + PEND_W'(issue_fire && issue_last_o) - PEND_W'(wb_done_q);
      if (start_i) begin
        for (int j = 0; j < K; j++) begin
          u_count_q[j] <= '0;
        end
      end else if (wb_we_q && !wb_mirror_q) begin
        u_count_q[wb_col_q] <= u_count_q[wb_col_q] + 1'b1;
      end
    end
  end

  // PORTS
  assign idle_o          = (state_q == ST_IDLE);
  assign done_req_o      = (state_q == ST_DONE);
  assign done_sb_o       = sb_q;
  assign done_singular_o = singular_q;

  always_comb begin
    if (state_q == ST_OUT_WRITE) begin
      aux_req_o  = 1'b1;
      aux_we_o   = 1'b1;
      aux_word_o = row_q;
      aux_data_o = out_word;
    end else begin
      aux_req_o  = (state_q == ST_LOAD) && (req_word_q < (IDX_W + 1)'(K));
      aux_we_o   = 1'b0;
      aux_word_o = req_word_q[IDX_W-1:0];
      aux_data_o = '0;
    end
  end

  // ASSERTIONS
  `BZF_ASSERT_HANDSHAKE(aux_out, aux_req_o, aux_gnt_i, {aux_we_o, aux_word_o, aux_data_o})
  `BZF_ASSERT_HANDSHAKE(issue_out, issue_req_o, issue_gnt_i, {issue_row_o, issue_col_o,
                                                              issue_first_o, issue_last_o,
                                                              issue_inverse_o, issue_partial_o})
  `BZF_ASSERT_HANDSHAKE(done_out, done_req_o, done_ack_i, {done_sb_o, done_singular_o})
  `BZF_ASSERT(saturated_only_when_busy, wb_saturated_q |-> busy)
  `BZF_ASSERT(pending_no_underflow, !(pending_q == '0 && wb_done_q))
  `BZF_ASSERT(rvalid_only_when_loading, aux_rvalid_i |-> state_q == ST_LOAD)
  `BZF_ASSERT(pivot_in_factorization,
              pivot_done |-> state_q inside {ST_COLUMN, ST_PIVOT_WAIT, ST_NEXT_WAIT})
  `BZF_ASSERT(writes_only_when_busy, (wb_we_q || wb_pivot_valid_q) |-> busy)
  `BZF_ASSERT(start_only_when_idle, start_i |-> state_q == ST_IDLE)

endmodule
