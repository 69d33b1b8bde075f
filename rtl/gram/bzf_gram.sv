// Gram pass of one subband on the array and equilibration of A into A'.
module bzf_gram
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_gram_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input job_table_t jobs_i,

  // ADMISSION
  input  logic g_valid_i,
  output logic g_ready_o,
  input  sb_t  g_sb_i,
  input  exp_t g_exp_i,

  // ARRAY
  output logic          pass_req_o,
  output age_t          pass_age_o,
  input  logic          pass_gnt_i,
  output logic          pass_done_o,
  output logic          issue_valid_o,
  input  logic          issue_ready_i,
  output arr_issue_t    issue_o,
  input  logic          tree_valid_i,
  input  arr_tree_res_t tree_i,

  // H ROWS
  output logic       hrd_req_o,
  output hrow_addr_t hrd_addr_o,
  input  logic       hrd_gnt_i,
  input  logic       hrd_rvalid_i,
  input  hrow_t      hrd_rdata_i,

  // A' ROWS
  output logic   a_valid_o,
  input  logic   a_ready_i,
  output a_row_t a_o
);

  `include "bzf_assert.svh"

  typedef enum logic [2:0] {
    G_IDLE,
    G_PASS,
    G_COLLECT,
    G_SCALE,
    G_NORM,
    G_SEND
  } gram_state_e;

  localparam int unsigned SIG_LOW_W = RAW_W / 2;  // sigma^2 is added in two halves

  gram_state_e state_q;
  sb_t         sb_q;
  exp_t        exp_q;
  logic        accept;
  sig_t        sig;
  logic        sig_ready;

  assign accept = g_valid_i && g_ready_o;

  // SIGMA^2 ALIGNMENT
  bzf_gram_sigma u_sigma (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (accept),
    .sig_mant_i (jobs_i[sb_q.car][sb_q.jslot].sigma2_mant),
    .sig_exp_i  (jobs_i[sb_q.car][sb_q.jslot].sigma2_exp),
    .h_exp_i    (exp_q),
    .sig_o      (sig),
    .sig_ready_o(sig_ready)
  );

  // ROW READS AND ISSUE
  bzf_gram_issue u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (accept),
    .car_i        (sb_q.car),
    .ctx_i        (sb_q.ctx),
    .age_i        (sb_q.age),
    .pass_en_i    (state_q == G_PASS),
    .pass_req_o   (pass_req_o),
    .pass_age_o   (pass_age_o),
    .pass_gnt_i   (pass_gnt_i),
    .pass_done_o  (pass_done_o),
    .issue_valid_o(issue_valid_o),
    .issue_ready_i(issue_ready_i),
    .issue_o      (issue_o),
    .hrd_req_o    (hrd_req_o),
    .hrd_addr_o   (hrd_addr_o),
    .hrd_gnt_i    (hrd_gnt_i),
    .hrd_rvalid_i (hrd_rvalid_i),
    .hrd_rdata_i  (hrd_rdata_i)
  );

  // RESULT COLLECTION
  // Results are registered, get sigma^2 on the diagonal in the next two stages,
  // low half first, and are written into the raw store and counted in the one
  // after.
  logic        [     PAIR_SLOTS-1:0] seen_q;
  logic        [           PAIR_W:0] result_count_q;
  raw_t                              raw_q                                     [RAW_SLOTS];
  pair_t                             tree_pair;
  logic                              tree_valid_q;
  pair_t                             tree_pair_q;
  logic                              tree_diag_q;
  raw_t                              tree_sum_q;
  logic                              half_valid_q;
  pair_t                             half_pair_q;
  logic        [      SIG_LOW_W-1:0] half_low_q;
  logic                              half_carry_q;
  logic        [RAW_W-SIG_LOW_W-1:0] half_high_q;
  logic        [RAW_W-SIG_LOW_W-1:0] half_sig_high_q;  // zero off the diagonal
  logic signed [          RAW_W-1:0] half_im_q;
  logic                              raw_valid_q;
  pair_t                             raw_pair_q;
  raw_t                              raw_new_q;

  assign tree_pair = tree_i.tag[PAIR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= 1'b0;
      half_valid_q <= 1'b0;
      raw_valid_q  <= 1'b0;
    end else begin
      tree_valid_q <= tree_valid_i;
      half_valid_q <= tree_valid_q;
      raw_valid_q  <= half_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_valid_i) begin
      tree_pair_q   <= tree_pair;
      tree_diag_q   <= PAIR_DIAG[tree_pair];
      tree_sum_q.re <= tree_i.total.re[RAW_W-1:0];
      tree_sum_q.im <= tree_i.total.im[RAW_W-1:0];
    end
    if (tree_valid_q) begin
      automatic logic [RAW_W-1:0] sig_add = tree_diag_q ? RAW_W'(sig) : '0;
      automatic
      logic [SIG_LOW_W:0]
      low = (SIG_LOW_W + 1)'(tree_sum_q.re[SIG_LOW_W-1:0]) +
          (SIG_LOW_W + 1)'(sig_add[SIG_LOW_W-1:0]);
      half_pair_q     <= tree_pair_q;
      half_low_q      <= low[SIG_LOW_W-1:0];
      half_carry_q    <= low[SIG_LOW_W];
      half_high_q     <= tree_sum_q.re[RAW_W-1:SIG_LOW_W];
      half_sig_high_q <= sig_add[RAW_W-1:SIG_LOW_W];
      half_im_q       <= tree_sum_q.im;
    end
    if (half_valid_q) begin
      raw_pair_q <= half_pair_q;
      raw_new_q.im <= half_im_q;
      raw_new_q.re <= {
        half_high_q + half_sig_high_q + (RAW_W - SIG_LOW_W)'(half_carry_q), half_low_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q         <= '0;
      result_count_q <= '0;
    end else if (accept) begin
      seen_q         <= '0;
      result_count_q <= '0;
    end else if (raw_valid_q) begin
      seen_q[raw_pair_q] <= 1'b1;
      result_count_q     <= result_count_q + (PAIR_W + 1)'(1);
    end
  end

  // RAW STORE
  // Filled by pair index, then shifted towards slot 0 by NORM_PAR a step while
  // the normalization takes its head.
  logic       [1:0] scale_step_q;
  norm_step_t       norm_step_q;
  logic             feeding_q;  // the raw store head goes into the normalization

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < RAW_SLOTS; slot++) begin
      if (feeding_q) begin
        if (slot + NORM_PAR < RAW_SLOTS) begin
          raw_q[slot] <= raw_q[slot+NORM_PAR];
        end
      end else if (raw_valid_q && (raw_pair_q == pair_t'(slot))) begin
        raw_q[slot] <= raw_new_q;
      end
    end
  end

  // EQUILIBRATION SHIFTS
  logic signed [RAW_W-1:0] diag_raw[NUM_LAYER];
  tshift_t                 t       [NUM_LAYER];

  always_comb begin
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      diag_raw[row] = raw_q[pair_index(row, row)].re;
    end
  end

  bzf_gram_scale u_scale (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .scale_i(state_q == G_SCALE),
    .step_i (scale_step_q),
    .diag_i (diag_raw),
    .t_o    (t)
  );

  // NORMALIZATION
  logic  [LAYER_W-1:0] send_row_q;
  logic                send_last;
  raw_t                raw_head   [NORM_PAR];
  krow_t               norm_row;

  always_comb begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      raw_head[slot] = raw_q[slot];
    end
  end

  bzf_gram_norm u_norm (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .feeding_i  (feeding_q),
    .norm_step_i(norm_step_q),
    .head_i     (raw_head),
    .t_i        (t),
    .send_i     (state_q == G_SEND),
    .advance_i  (a_valid_o && a_ready_i),
    .row_o      (norm_row)
  );

  // CONTROL
  assign send_last = (send_row_q == LAYER_W'(NUM_LAYER - 1));
  assign g_ready_o = (state_q == G_IDLE);
  assign a_valid_o = (state_q == G_SEND);

  always_comb begin
    a_o      = '0;
    a_o.sb   = sb_q;
    a_o.row  = send_row_q;
    a_o.last = send_last;
    a_o.data = norm_row;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      a_o.tshift[row] = t[row];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= G_IDLE;
      sb_q         <= '0;
      exp_q        <= '0;
      scale_step_q <= '0;
      norm_step_q  <= '0;
      feeding_q    <= 1'b0;
      send_row_q   <= '0;
    end else begin
      unique case (state_q)
        G_IDLE: begin
          if (accept) begin
            sb_q    <= g_sb_i;
            exp_q   <= g_exp_i;
            state_q <= G_PASS;
          end
        end
        G_PASS: begin
          if (pass_done_o) begin
            state_q <= G_COLLECT;
          end
        end
        G_COLLECT: begin
          if (result_count_q == (PAIR_W + 1)'(NUM_PAIR)) begin
            scale_step_q <= '0;
            state_q      <= G_SCALE;
          end
        end
        G_SCALE: begin
          scale_step_q <= scale_step_q + 2'd1;
          if (scale_step_q == 2'd3) begin
            norm_step_q <= '0;
            feeding_q   <= 1'b1;
            state_q     <= G_NORM;
          end
        end
        G_NORM: begin
          norm_step_q <= norm_step_q + STEP_W'(1);
          if (norm_step_q == STEP_W'(NORM_STEPS - 1)) begin
            feeding_q <= 1'b0;
          end
          if (norm_step_q == STEP_W'(NORM_STEPS + NORM_LAT)) begin
            send_row_q <= '0;
            state_q    <= G_SEND;
          end
        end
        G_SEND: begin
          if (a_ready_i) begin
            send_row_q <= send_row_q + LAYER_W'(1);
            if (send_last) begin
              state_q <= G_IDLE;
            end
          end
        end
        default: state_q <= G_IDLE;
      endcase
    end
  end

  // ASSERTIONS
  `BZF_ASSERT_INIT(a_pairs_fit_tag, NUM_PAIR <= (1 << TAG_W))
  // An offer can be withdrawn before it is taken, so only its payload is held.
  `BZF_ASSERT(a_g_in_sb_stable, (g_valid_i && !g_ready_o) |=> (!g_valid_i || $stable(g_sb_i)))
  `BZF_ASSERT(a_g_in_exp_stable, (g_valid_i && !g_ready_o) |=> (!g_valid_i || $stable(g_exp_i)))
  `BZF_ASSERT_HANDSHAKE(a_arow, a_valid_o, a_ready_i, a_o)
  `BZF_ASSERT(a_tree_expected, tree_valid_i |-> (state_q inside {G_PASS, G_COLLECT}) && sig_ready)
  `BZF_ASSERT(a_tree_tag_range, tree_valid_i |-> (int'(tree_i.tag) < NUM_PAIR))
  `BZF_ASSERT_INIT(a_raw_slots_fit, RAW_SLOTS <= PAIR_SLOTS)
  `BZF_ASSERT(a_raw_pair_range, raw_valid_q |-> (32'(raw_pair_q) < NUM_PAIR))
  `BZF_ASSERT(a_tree_once, raw_valid_q |-> !seen_q[raw_pair_q])
  `BZF_ASSERT(a_tree_complete, (state_q == G_SCALE) |-> (&seen_q[NUM_PAIR-1:0]))
  `BZF_ASSERT(
      a_tree_fits,
      tree_valid_i |-> ((&tree_i.total.re[ACC_W-1:RAW_W-1]) || !(|tree_i.total.re[ACC_W-1:RAW_W-1])) && ((&tree_i.total.im[ACC_W-1:RAW_W-1]) || !(|tree_i.total.im[ACC_W-1:RAW_W-1])))
  `BZF_ASSERT_KNOWN(a_valid_known, {g_ready_o, pass_req_o, issue_valid_o, hrd_req_o, a_valid_o})
  `BZF_COVER(c_arow_stall, a_valid_o && !a_ready_i)

endmodule
