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

  sb_t                                                        slot_start_sb;
  krow_t                                                      slot_aux_rdata;
  rcp_resp_t                                                  slot_rcp_resp;
  logic        [ SLOTS-1:0]                                   slot_wb_done;
  logic        [ SLOTS-1:0]                                   slot_pivot_valid;
  logic        [ SLOTS-1:0]                                   slot_partial_valid;
  logic        [ SLOTS-1:0]                                   slot_we;
  logic        [ SLOTS-1:0]                                   slot_saturated;

  // DATAPATH SIGNALS
  logic                                                       issue_valid;
  logic                                                       issue_first;
  logic                                                       issue_last;
  logic        [INFO_W-1:0]                                   issue_info;
  logic signed [ LANES-1:0][                W_W-1:0]          issue_a_re;
  logic signed [ LANES-1:0][                W_W-1:0]          issue_a_im;
  logic signed [ LANES-1:0][                L_W-1:0]          issue_b_re;
  logic signed [ LANES-1:0][                L_W-1:0]          issue_b_im;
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
      .start_sb_i      (slot_start_sb),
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
      .aux_rdata_i     (slot_aux_rdata),
      .rcp_valid_o     (slot_rcp_valid[s]),
      .rcp_ready_i     (slot_rcp_ready[s]),
      .rcp_o           (slot_rcp[s]),
      .rcp_resp_valid_i(slot_rcp_resp_valid[s]),
      .rcp_resp_i      (slot_rcp_resp),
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
      .pivot_valid_i   (slot_pivot_valid[s]),
      .partial_valid_i (slot_partial_valid[s]),
      .pivot_i         (pivot),
      .pivot_diag_i    (pivot_diag),
      .w_we_i          (slot_we[s]),
      .w_mirror_i      (w_mirror),
      .w_row_i         (w_row),
      .w_col_i         (w_col),
      .w_re_i          (w_re),
      .w_im_i          (w_im),
      .w_saturated_i   (slot_saturated[s]),
      .s1_done_i       (slot_wb_done[s])
    );
  end

  // ARBITRATION
  bzf_chol_arb #(
      .LANES(LANES),
      .W_W  (W_W),
      .L_W  (L_W)
  ) u_arb (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .c_valid_i            (c_valid_i),
    .c_ready_o            (c_ready_o),
    .c_sb_i               (c_sb_i),
    .done_valid_o         (done_valid_o),
    .done_o               (done_o),
    .done_singular_o      (done_singular_o),
    .aux_req_o            (aux_req_o),
    .aux_o                (aux_o),
    .aux_gnt_i            (aux_gnt_i),
    .aux_rvalid_i         (aux_rvalid_i),
    .aux_rdata_i          (aux_rdata_i),
    .rcp_valid_o          (rcp_valid_o),
    .rcp_ready_i          (rcp_ready_i),
    .rcp_o                (rcp_o),
    .rcp_resp_valid_i     (rcp_resp_valid_i),
    .rcp_resp_i           (rcp_resp_i),
    .slot_start_o         (slot_start),
    .slot_start_sb_o      (slot_start_sb),
    .slot_idle_i          (slot_idle),
    .slot_done_req_i      (slot_done_req),
    .slot_done_ack_o      (slot_done_ack),
    .slot_sb_i            (slot_sb),
    .slot_singular_i      (slot_singular),
    .slot_aux_req_i       (slot_aux_req),
    .slot_aux_we_i        (slot_aux_we),
    .slot_aux_word_i      (slot_aux_word),
    .slot_aux_data_i      (slot_aux_data),
    .slot_aux_gnt_o       (slot_aux_gnt),
    .slot_aux_rvalid_o    (slot_aux_rvalid),
    .slot_aux_rdata_o     (slot_aux_rdata),
    .slot_rcp_valid_i     (slot_rcp_valid),
    .slot_rcp_i           (slot_rcp),
    .slot_rcp_ready_o     (slot_rcp_ready),
    .slot_rcp_resp_valid_o(slot_rcp_resp_valid),
    .slot_rcp_resp_o      (slot_rcp_resp),
    .slot_issue_req_i     (slot_issue_req),
    .slot_issue_gnt_o     (slot_issue_gnt),
    .slot_issue_first_i   (slot_issue_first),
    .slot_issue_last_i    (slot_issue_last),
    .slot_issue_inverse_i (slot_issue_inverse),
    .slot_issue_partial_i (slot_issue_partial),
    .slot_issue_row_i     (slot_issue_row),
    .slot_issue_col_i     (slot_issue_col),
    .slot_lane_a_re_i     (slot_lane_a_re),
    .slot_lane_a_im_i     (slot_lane_a_im),
    .slot_lane_b_re_i     (slot_lane_b_re),
    .slot_lane_b_im_i     (slot_lane_b_im),
    .mac_valid_o          (issue_valid),
    .mac_first_o          (issue_first),
    .mac_last_o           (issue_last),
    .mac_info_o           (issue_info),
    .mac_a_re_o           (issue_a_re),
    .mac_a_im_o           (issue_a_im),
    .mac_b_re_o           (issue_b_re),
    .mac_b_im_o           (issue_b_im),
    .wb_slot_i            (s1_slot),
    .wb_done_i            (s1_done),
    .wb_pivot_valid_i     (pivot_valid),
    .wb_partial_valid_i   (partial_valid),
    .wb_we_i              (w_we),
    .wb_saturated_i       (w_saturated),
    .slot_wb_done_o       (slot_wb_done),
    .slot_pivot_valid_o   (slot_pivot_valid),
    .slot_partial_valid_o (slot_partial_valid),
    .slot_we_o            (slot_we),
    .slot_saturated_o     (slot_saturated)
  );

  // MAC
  bzf_chol_mac #(
      .LANES (LANES),
      .A_W   (W_W),
      .B_W   (L_W),
      .SUM_W (SUM_W),
      .INFO_W(INFO_W)
  ) u_mac (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (issue_valid),
    .in_first_i  (issue_first),
    .in_last_i   (issue_last),
    .in_info_i   (issue_info),
    .a_re_i      (issue_a_re),
    .a_im_i      (issue_a_im),
    .b_re_i      (issue_b_re),
    .b_im_i      (issue_b_im),
    .ahead_info_o(mac_ahead_info),
    .look_valid_o(mac_look_valid),
    .look_info_o (mac_look_info),
    .init_re_i   (init_re),
    .init_im_i   (init_im),
    .out_valid_o (mac_valid),
    .out_info_o  (mac_info),
    .out_re_o    (mac_re),
    .out_im_o    (mac_im),
    .busy_o      (mac_busy)
  );

  // WRITEBACK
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
    .in_slot_i      (mac_info[INFO_W-1]),
    .in_inverse_i   (mac_info[2*IDX_W+1]),
    .in_partial_i   (mac_info[2*IDX_W]),
    .in_row_i       (mac_info[IDX_W+:IDX_W]),
    .in_col_i       (mac_info[0+:IDX_W]),
    .in_re_i        (mac_re),
    .in_im_i        (mac_im),
    .look_slot_i    (mac_look_info[INFO_W-1]),
    .base_i         (slot_base),
    .r_fix_i        (slot_r_fix),
    .diag_i         (slot_diag),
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

  // ASSERTIONS
  `BZF_ASSERT(datapath_drains, !(mac_busy || wb_busy) |-> !(mac_valid || w_we))

endmodule
