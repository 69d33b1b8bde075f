// Exact inverse of A' by LDL^H and back substitution, two subbands in flight.
module bzf_chol
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_chol_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic c_valid_i,
  output logic c_ready_o,
  input  sb_t  c_sb_i,

  output logic     aux_req_o,
  output aux_req_t aux_o,
  input  logic     aux_gnt_i,
  input  logic     aux_rvalid_i,
  input  krow_t    aux_rdata_i,

  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  output logic done_valid_o,
  output sb_t  done_o,
  output logic done_singular_o
);

  `include "bzf_assert.svh"

  // FORMATS
  localparam int unsigned SLOTS = 2;
  localparam int unsigned LANES = 8;
  localparam int unsigned IDX_W = LAYER_W;
  localparam int unsigned W_W = 48;  // U in Q1.30, X in a per-subband fixed point
  localparam int unsigned L_W = 32;  // L in Q10.22
  localparam int unsigned SUM_W = W_W + L_W + 8;
  localparam int unsigned RM_W = 33;  // refined reciprocal mantissa
  localparam int unsigned INFO_W = 3 + 2 * IDX_W;

  // SLOT SIGNALS
  logic        [ SLOTS-1:0]                                   slot_start;
  logic        [ SLOTS-1:0]                                   slot_idle;
  logic        [ SLOTS-1:0]                                   slot_done_req;
  logic        [ SLOTS-1:0]                                   slot_done_ack;
  sb_t         [ SLOTS-1:0]                                   slot_sb;
  logic        [ SLOTS-1:0]                                   slot_singular;
  logic        [ SLOTS-1:0]                                   slot_aux_req;
  logic        [ SLOTS-1:0]                                   slot_aux_we;
  logic        [ SLOTS-1:0][              IDX_W-1:0]          slot_aux_word;
  krow_t       [ SLOTS-1:0]                                   slot_aux_data;
  logic        [ SLOTS-1:0]                                   slot_aux_gnt;
  logic        [ SLOTS-1:0]                                   slot_aux_rvalid;
  logic        [ SLOTS-1:0]                                   slot_rcp_valid;
  logic        [ SLOTS-1:0]                                   slot_rcp_ready;
  rcp_req_t    [ SLOTS-1:0]                                   slot_rcp;
  logic        [ SLOTS-1:0]                                   slot_rcp_resp_valid;
  logic        [ SLOTS-1:0]                                   slot_issue_req;
  logic        [ SLOTS-1:0]                                   slot_issue_gnt;
  logic        [ SLOTS-1:0]                                   slot_issue_first;
  logic        [ SLOTS-1:0]                                   slot_issue_last;
  logic        [ SLOTS-1:0]                                   slot_issue_inverse;
  logic        [ SLOTS-1:0]                                   slot_issue_partial;
  logic        [ SLOTS-1:0][              IDX_W-1:0]          slot_issue_row;
  logic        [ SLOTS-1:0][              IDX_W-1:0]          slot_issue_col;
  logic signed [ SLOTS-1:0][              LANES-1:0][W_W-1:0] slot_lane_a_re;
  logic signed [ SLOTS-1:0][              LANES-1:0][W_W-1:0] slot_lane_a_im;
  logic signed [ SLOTS-1:0][              LANES-1:0][L_W-1:0] slot_lane_b_re;
  logic signed [ SLOTS-1:0][              LANES-1:0][L_W-1:0] slot_lane_b_im;
  cplx18_t     [ SLOTS-1:0]                                   slot_base;
  logic signed [ SLOTS-1:0][             MANT_W-1:0]          slot_diag;
  logic        [ SLOTS-1:0][RM_W+CHOL_PROD_FRAC-1:0]          slot_r_fix;

  // DATAPATH SIGNALS
  logic                                                       issue_valid;
  logic                                                       issue_slot;
  logic                                                       mac_valid;
  logic        [INFO_W-1:0]                                   mac_info;
  logic signed [ SUM_W-1:0]                                   mac_re;
  logic signed [ SUM_W-1:0]                                   mac_im;
  logic                                                       mac_busy;
  // Only the column of the op ahead is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [INFO_W-1:0]                                   mac_ahead_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       mac_look_valid;
  logic        [INFO_W-1:0]                                   mac_look_info;
  logic signed [ SUM_W-1:0]                                   init_re;
  logic signed [ SUM_W-1:0]                                   init_im;
  logic                                                       look_slot;
  logic                                                       wb_slot;
  logic                                                       s1_slot;
  logic                                                       s1_done;
  logic                                                       pivot_valid;
  logic                                                       partial_valid;
  logic signed [   L_W-1:0]                                   pivot;
  logic signed [MANT_W-1:0]                                   pivot_diag;
  logic                                                       w_we;
  logic                                                       w_saturated;
  logic                                                       w_mirror;
  logic        [ IDX_W-1:0]                                   w_row;
  logic        [ IDX_W-1:0]                                   w_col;
  logic signed [   W_W-1:0]                                   w_re;
  logic signed [   W_W-1:0]                                   w_im;
  logic                                                       wb_busy;

  // SLOTS
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    bzf_chol_slot #(
        .LANES(LANES),
        .W_W  (W_W),
        .L_W  (L_W),
        .RM_W (RM_W)
    ) u_slot (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (slot_start[s]),
      .start_sb_i      (c_sb_i),
      .idle_o          (slot_idle[s]),
      .done_req_o      (slot_done_req[s]),
      .done_ack_i      (slot_done_ack[s]),
      .done_sb_o       (slot_sb[s]),
      .done_singular_o (slot_singular[s]),
      .aux_req_o       (slot_aux_req[s]),
      .aux_we_o        (slot_aux_we[s]),
      .aux_word_o      (slot_aux_word[s]),
      .aux_data_o      (slot_aux_data[s]),
      .aux_gnt_i       (slot_aux_gnt[s]),
      .aux_rvalid_i    (slot_aux_rvalid[s]),
      .aux_rdata_i     (aux_rdata_i),
      .rcp_valid_o     (slot_rcp_valid[s]),
      .rcp_ready_i     (slot_rcp_ready[s]),
      .rcp_o           (slot_rcp[s]),
      .rcp_resp_valid_i(slot_rcp_resp_valid[s]),
      .rcp_resp_i      (rcp_resp_i),
      .issue_req_o     (slot_issue_req[s]),
      .issue_gnt_i     (slot_issue_gnt[s]),
      .issue_first_o   (slot_issue_first[s]),
      .issue_last_o    (slot_issue_last[s]),
      .issue_inverse_o (slot_issue_inverse[s]),
      .issue_partial_o (slot_issue_partial[s]),
      .issue_row_o     (slot_issue_row[s]),
      .issue_col_o     (slot_issue_col[s]),
      .lane_a_re_o     (slot_lane_a_re[s]),
      .lane_a_im_o     (slot_lane_a_im[s]),
      .lane_b_re_o     (slot_lane_b_re[s]),
      .lane_b_im_o     (slot_lane_b_im[s]),
      .ahead_col_i     (mac_ahead_info[0+:IDX_W]),
      .look_partial_i  (mac_look_info[2*IDX_W]),
      .look_row_i      (mac_look_info[IDX_W+:IDX_W]),
      .look_col_i      (mac_look_info[0+:IDX_W]),
      .look_base_o     (slot_base[s]),
      .look_diag_row_i (mac_info[IDX_W+:IDX_W]),
      .look_diag_o     (slot_diag[s]),
      .look_r_fix_o    (slot_r_fix[s]),
      .pivot_valid_i   (pivot_valid && (s1_slot == 1'(s))),
      .partial_valid_i (partial_valid && (s1_slot == 1'(s))),
      .pivot_i         (pivot),
      .pivot_diag_i    (pivot_diag),
      .w_we_i          (w_we && (s1_slot == 1'(s))),
      .w_mirror_i      (w_mirror),
      .w_row_i         (w_row),
      .w_col_i         (w_col),
      .w_re_i          (w_re),
      .w_im_i          (w_im),
      .w_saturated_i   (w_saturated && (s1_slot == 1'(s))),
      .s1_done_i       (s1_done && (s1_slot == 1'(s)))
    );
  end

  // SUBBAND INTAKE AND AGE
  // older_q names the slot whose subband was accepted first. It has priority
  // on the MAC, the aux port, the reciprocal port and the done pulse.
  logic older_q;
  logic start_slot;
  logic accept;
  logic done_slot;
  logic done_take;

  assign c_ready_o  = rst_ni && (slot_idle != '0);
  assign start_slot = !slot_idle[0];
  assign accept     = c_valid_i && c_ready_o;

  always_comb begin
    slot_start = '0;
    slot_start[start_slot] = accept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= 1'b0;
    end else if (accept && slot_idle[!start_slot]) begin
      older_q <= start_slot;
    end else if (done_take) begin
      older_q <= !done_slot;
    end
  end

  // DONE
  // The scheduler decodes the done fields further, so they leave from
  // registers. A slot is acknowledged when its report is loaded, and the
  // pulse follows a cycle later.
  logic done_valid_q;
  sb_t  done_sb_q;
  logic done_singular_q;

  assign done_slot = slot_done_req[older_q] ? older_q : !older_q;
  assign done_take = (slot_done_req != '0);

  always_comb begin
    slot_done_ack = '0;
    slot_done_ack[done_slot] = done_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q    <= 1'b0;
      done_sb_q       <= '0;
      done_singular_q <= 1'b0;
    end else begin
      done_valid_q    <= done_take;
      done_sb_q       <= slot_sb[done_slot];
      done_singular_q <= slot_singular[done_slot];
    end
  end

  assign done_valid_o    = done_valid_q;
  assign done_o          = done_sb_q;
  assign done_singular_o = done_singular_q;

  // MAC ISSUE
  // A dot product longer than one chunk issues on consecutive cycles, so the
  // grant stays with its slot until the last chunk.
  logic lock_q;
  logic lock_slot_q;

  assign issue_slot  = lock_q ? lock_slot_q : (slot_issue_req[older_q] ? older_q : !older_q);
  assign issue_valid = slot_issue_req[issue_slot];

  always_comb begin
    slot_issue_gnt = '0;
    slot_issue_gnt[issue_slot] = issue_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_slot_q <= 1'b0;
    end else if (issue_valid) begin
      lock_q      <= !slot_issue_last[issue_slot];
      lock_slot_q <= issue_slot;
    end
  end

  bzf_chol_mac #(
      .LANES (LANES),
      .A_W   (W_W),
      .B_W   (L_W),
      .SUM_W (SUM_W),
      .INFO_W(INFO_W)
  ) u_mac (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(issue_valid),
    .in_first_i(slot_issue_first[issue_slot]),
    .in_last_i(slot_issue_last[issue_slot]),
    .in_info_i({
      issue_slot,
      slot_issue_inverse[issue_slot],
      slot_issue_partial[issue_slot],
      slot_issue_row[issue_slot],
      slot_issue_col[issue_slot]
    }),
    .a_re_i(slot_lane_a_re[issue_slot]),
    .a_im_i(slot_lane_a_im[issue_slot]),
    .b_re_i(slot_lane_b_re[issue_slot]),
    .b_im_i(slot_lane_b_im[issue_slot]),
    .ahead_info_o(mac_ahead_info),
    .look_valid_o(mac_look_valid),
    .look_info_o(mac_look_info),
    .init_re_i(init_re),
    .init_im_i(init_im),
    .out_valid_o(mac_valid),
    .out_info_o(mac_info),
    .out_re_o(mac_re),
    .out_im_o(mac_im),
    .busy_o(mac_busy)
  );

  // WRITEBACK
  assign look_slot = mac_look_info[INFO_W-1];
  assign wb_slot   = mac_info[INFO_W-1];

  bzf_chol_wb #(
      .SUM_W(SUM_W),
      .W_W  (W_W),
      .L_W  (L_W),
      .RM_W (RM_W)
  ) u_wb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .look_valid_i   (mac_look_valid),
    .look_inverse_i (mac_look_info[2*IDX_W+1]),
    .look_partial_i (mac_look_info[2*IDX_W]),
    .look_row_i     (mac_look_info[IDX_W+:IDX_W]),
    .look_col_i     (mac_look_info[0+:IDX_W]),
    .init_re_o      (init_re),
    .init_im_o      (init_im),
    .in_valid_i     (mac_valid),
    .in_slot_i      (wb_slot),
    .in_inverse_i   (mac_info[2*IDX_W+1]),
    .in_partial_i   (mac_info[2*IDX_W]),
    .in_row_i       (mac_info[IDX_W+:IDX_W]),
    .in_col_i       (mac_info[0+:IDX_W]),
    .in_re_i        (mac_re),
    .in_im_i        (mac_im),
    .base_i         (slot_base[look_slot]),
    .r_fix_i        (slot_r_fix[look_slot]),
    .diag_i         (slot_diag[wb_slot]),
    .s1_slot_o      (s1_slot),
    .s1_done_o      (s1_done),
    .pivot_valid_o  (pivot_valid),
    .partial_valid_o(partial_valid),
    .pivot_o        (pivot),
    .pivot_diag_o   (pivot_diag),
    .w_we_o         (w_we),
    .w_mirror_o     (w_mirror),
    .w_row_o        (w_row),
    .w_col_o        (w_col),
    .w_re_o         (w_re),
    .w_im_o         (w_im),
    .saturated_o    (w_saturated),
    .busy_o         (wb_busy)
  );

  // AUX PORT
  // The chosen slot is held until the grant so that the request stays stable. The scratchpad
  // grants from a register and can grant a cycle in which nothing is requested, so a slot sees
  // the grant only with its own request.
  logic aux_lock_q;
  logic aux_lock_slot_q;
  logic aux_slot;
  logic read_slot_q;

  assign aux_slot  = aux_lock_q ? aux_lock_slot_q : (slot_aux_req[older_q] ? older_q : !older_q);
  assign aux_req_o = slot_aux_req[aux_slot];

  always_comb begin
    aux_o                        = '0;
    aux_o.we                     = slot_aux_we[aux_slot];
    aux_o.car                    = slot_sb[aux_slot].car;
    aux_o.ctx                    = slot_sb[aux_slot].ctx;
    aux_o.word                   = slot_aux_word[aux_slot];
    aux_o.data                   = slot_aux_data[aux_slot];
    slot_aux_gnt                 = '0;
    slot_aux_gnt[aux_slot]       = aux_gnt_i && aux_req_o;
    slot_aux_rvalid              = '0;
    slot_aux_rvalid[read_slot_q] = aux_rvalid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_lock_q      <= 1'b0;
      aux_lock_slot_q <= 1'b0;
      read_slot_q     <= 1'b0;
    end else begin
      aux_lock_q      <= aux_req_o && !aux_gnt_i;
      aux_lock_slot_q <= aux_slot;
      if (aux_req_o && aux_gnt_i && !aux_o.we) begin
        read_slot_q <= aux_slot;
      end
    end
  end

  // RECIPROCAL PORT
  logic rcp_lock_q;
  logic rcp_lock_slot_q;
  logic rcp_slot;

  assign rcp_slot = rcp_lock_q ? rcp_lock_slot_q : (slot_rcp_valid[older_q] ? older_q : !older_q);
  assign rcp_valid_o = slot_rcp_valid[rcp_slot];

  always_comb begin
    rcp_o                                  = slot_rcp[rcp_slot];
    rcp_o.tag                              = tag_t'(rcp_slot);
    slot_rcp_ready                         = '0;
    slot_rcp_ready[rcp_slot]               = rcp_ready_i;
    slot_rcp_resp_valid                    = '0;
    slot_rcp_resp_valid[rcp_resp_i.tag[0]] = rcp_resp_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcp_lock_q      <= 1'b0;
      rcp_lock_slot_q <= 1'b0;
    end else begin
      rcp_lock_q      <= rcp_valid_o && !rcp_ready_i;
      rcp_lock_slot_q <= rcp_slot;
    end
  end

  // ASSERTIONS
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(accept) - 2'(done_valid_o);
    end
  end

  `BZF_ASSERT_HANDSHAKE(c_in, c_valid_i, c_ready_o, c_sb_i)
  `BZF_ASSERT_HANDSHAKE(aux_out, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT_HANDSHAKE(rcp_out, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT_KNOWN(done_known, done_valid_o)
  `BZF_ASSERT_KNOWN(issue_known, issue_valid)
  `BZF_ASSERT(in_flight_limit, in_flight_q <= 2'd2)
  `BZF_ASSERT(done_matches_accept, done_valid_o |-> in_flight_q != '0)
  `BZF_ASSERT(slot_gnt_only_on_req, (slot_aux_gnt & ~slot_aux_req) == '0)
  `BZF_ASSERT(chunks_stay_together, lock_q |-> slot_issue_req[lock_slot_q])
  `BZF_ASSERT(response_tag_is_slot, rcp_resp_valid_i |-> rcp_resp_i.tag < tag_t'(SLOTS))
  `BZF_ASSERT(datapath_drains, !(mac_busy || wb_busy) |-> !(mac_valid || w_we))

endmodule
