// Harness for gram followed by dom, with the array, scratchpad and reciprocal ports left open.
module tb_gramdom
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
    localparam int unsigned NUM_SLOT = NUM_CAR * NUM_JSLOT
) (
    input logic clk_i,
    input logic rst_ni,

    // build
    output logic [7:0] num_ant_o,
    output logic [7:0] num_layer_o,
    output logic [7:0] num_car_o,
    output logic [7:0] num_lane_o,

    // job parameters, slot s = car * NUM_JSLOT + jslot
    input logic [   NUM_SLOT*16-1:0] sigma2_mant_i,
    input logic [    NUM_SLOT*8-1:0] sigma2_exp_i,
    input logic [NUM_SLOT*THR_W-1:0] thr1_i,
    input logic [NUM_SLOT*THR_W-1:0] thr2_i,
    input logic [NUM_SLOT*THR_W-1:0] thr3_i,

    // admission
    input  logic                   g_valid_i,
    output logic                   g_ready_o,
    input  logic [$bits(sb_t)-1:0] g_sb_i,
    input  logic [            7:0] g_exp_i,

    // array
    output logic                         pass_req_o,
    output logic [            AGE_W-1:0] pass_age_o,
    input  logic                         pass_gnt_i,
    output logic                         pass_done_o,
    output logic                         issue_valid_o,
    input  logic                         issue_ready_i,
    output logic                         issue_mode_o,
    output logic                         issue_first_o,
    output logic                         issue_last_o,
    output logic [          SHIFT_W-1:0] issue_shift_o,
    output logic [            TAG_W-1:0] issue_tag_o,
    output logic [$bits(lane_ops_t)-1:0] issue_a_o,
    output logic [$bits(lane_ops_t)-1:0] issue_b_o,
    input  logic                         tree_valid_i,
    input  logic [            TAG_W-1:0] tree_tag_i,
    input  logic [            ACC_W-1:0] tree_re_i,
    input  logic [            ACC_W-1:0] tree_im_i,

    // scratchpad
    output logic                          hrd_req_o,
    output logic [$bits(hrow_addr_t)-1:0] hrd_addr_o,
    input  logic                          hrd_gnt_i,
    input  logic                          hrd_rvalid_i,
    input  logic [     $bits(hrow_t)-1:0] hrd_rdata_i,

    // A' rows between the units
    output logic                     a_valid_o,
    output logic                     a_ready_o,
    output logic [  $bits(sb_t)-1:0] a_sb_o,
    output logic [$bits(tvec_t)-1:0] a_tshift_o,
    output logic [      LAYER_W-1:0] a_row_o,
    output logic                     a_last_o,
    output logic [$bits(krow_t)-1:0] a_data_o,

    // reciprocal
    output logic                   rcp_valid_o,
    input  logic                   rcp_ready_i,
    output logic                   rcp_op_o,
    output logic [      RECIP_W:0] rcp_mant_o,
    output logic [RECIP_EXP_W-1:0] rcp_exp_o,
    output logic [      TAG_W-1:0] rcp_tag_o,
    input  logic                   rcp_resp_valid_i,
    input  logic                   rcp_resp_err_i,
    input  logic [    RECIP_W-1:0] rcp_resp_mant_i,
    input  logic [RECIP_EXP_W-1:0] rcp_resp_exp_i,
    input  logic [      TAG_W-1:0] rcp_resp_tag_i,

    // series rows
    output logic                     s_valid_o,
    input  logic                     s_ready_i,
    output logic [  $bits(sb_t)-1:0] s_sb_o,
    output logic [              2:0] s_terms_o,
    output logic [      LAYER_W-1:0] s_row_o,
    output logic                     s_last_o,
    output logic [$bits(krow_t)-1:0] s_data_o,

    // aux writes
    output logic                     aux_req_o,
    input  logic                     aux_gnt_i,
    output logic                     aux_we_o,
    output logic [        CAR_W-1:0] aux_car_o,
    output logic [        CTX_W-1:0] aux_ctx_o,
    output logic [      LAYER_W-1:0] aux_word_o,
    output logic [$bits(krow_t)-1:0] aux_data_o,

    // decision
    output logic                     dec_valid_o,
    output logic [  $bits(sb_t)-1:0] dec_sb_o,
    output logic                     dec_path_o,
    output logic [              2:0] dec_terms_o,
    output logic [      RATIO_W-1:0] dec_ratio_o,
    output logic [$bits(tvec_t)-1:0] dec_tshift_o
);

  job_table_t    jobs;
  arr_issue_t    issue;
  arr_tree_res_t tree;
  hrow_addr_t    hrd_addr;
  logic          a_valid;
  logic          a_ready;
  a_row_t        a_row;
  rcp_req_t      rcp_req;
  rcp_resp_t     rcp_resp;
  s_row_t        s_row;
  aux_req_t      aux;
  dom_dec_t      dec;

  assign num_ant_o   = 8'(NUM_ANT);
  assign num_layer_o = 8'(NUM_LAYER);
  assign num_car_o   = 8'(NUM_CAR);
  assign num_lane_o  = 8'(NUM_LANE);

  // JOB TABLE
  always_comb begin
    jobs = '0;
    for (int unsigned car = 0; car < NUM_CAR; car++) begin
      for (int unsigned jslot = 0; jslot < NUM_JSLOT; jslot++) begin
        automatic int unsigned slot = car * NUM_JSLOT + jslot;
        jobs[car][jslot].valid       = 1'b1;
        jobs[car][jslot].running     = 1'b1;
        jobs[car][jslot].sigma2_mant = sigma2_mant_i[slot*16+:16];
        jobs[car][jslot].sigma2_exp  = sigma2_exp_i[slot*8+:8];
        jobs[car][jslot].thr1        = thr1_i[slot*THR_W+:THR_W];
        jobs[car][jslot].thr2        = thr2_i[slot*THR_W+:THR_W];
        jobs[car][jslot].thr3        = thr3_i[slot*THR_W+:THR_W];
      end
    end
  end

  // FLATTENED PORTS
  assign issue_mode_o  = issue.mode;
  assign issue_first_o = issue.first;
  assign issue_last_o  = issue.last;
  assign issue_shift_o = issue.shift;
  assign issue_tag_o   = issue.tag;
  assign issue_a_o     = issue.a;
  assign issue_b_o     = issue.b;
  assign tree.tag      = tree_tag_i;
  assign tree.total    = '{re: tree_re_i, im: tree_im_i};
  assign hrd_addr_o    = hrd_addr;

  assign a_valid_o     = a_valid;
  assign a_ready_o     = a_ready;
  assign a_sb_o        = a_row.sb;
  assign a_tshift_o    = a_row.tshift;
  assign a_row_o       = a_row.row;
  assign a_last_o      = a_row.last;
  assign a_data_o      = a_row.data;

  assign rcp_op_o      = rcp_req.op;
  assign rcp_mant_o    = rcp_req.mant;
  assign rcp_exp_o     = rcp_req.exp;
  assign rcp_tag_o     = rcp_req.tag;
  assign rcp_resp.err  = rcp_resp_err_i;
  assign rcp_resp.mant = rcp_resp_mant_i;
  assign rcp_resp.exp  = rcp_resp_exp_i;
  assign rcp_resp.tag  = rcp_resp_tag_i;

  assign s_sb_o        = s_row.sb;
  assign s_terms_o     = s_row.terms;
  assign s_row_o       = s_row.row;
  assign s_last_o      = s_row.last;
  assign s_data_o      = s_row.data;

  assign aux_we_o      = aux.we;
  assign aux_car_o     = aux.car;
  assign aux_ctx_o     = aux.ctx;
  assign aux_word_o    = aux.word;
  assign aux_data_o    = aux.data;

  assign dec_sb_o      = dec.sb;
  assign dec_path_o    = dec.path;
  assign dec_terms_o   = dec.terms;
  assign dec_ratio_o   = dec.ratio;
  assign dec_tshift_o  = dec.tshift;

  // UNITS
  bzf_gram u_gram (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .jobs_i       (jobs),
      .g_valid_i    (g_valid_i),
      .g_ready_o    (g_ready_o),
      .g_sb_i       (g_sb_i),
      .g_exp_i      (g_exp_i),
      .pass_req_o   (pass_req_o),
      .pass_age_o   (pass_age_o),
      .pass_gnt_i   (pass_gnt_i),
      .pass_done_o  (pass_done_o),
      .issue_valid_o(issue_valid_o),
      .issue_ready_i(issue_ready_i),
      .issue_o      (issue),
      .tree_valid_i (tree_valid_i),
      .tree_i       (tree),
      .hrd_req_o    (hrd_req_o),
      .hrd_addr_o   (hrd_addr),
      .hrd_gnt_i    (hrd_gnt_i),
      .hrd_rvalid_i (hrd_rvalid_i),
      .hrd_rdata_i  (hrd_rdata_i),
      .a_valid_o    (a_valid),
      .a_ready_i    (a_ready),
      .a_o          (a_row)
  );

  bzf_dom u_dom (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .jobs_i          (jobs),
      .a_valid_i       (a_valid),
      .a_ready_o       (a_ready),
      .a_i             (a_row),
      .rcp_valid_o     (rcp_valid_o),
      .rcp_ready_i     (rcp_ready_i),
      .rcp_o           (rcp_req),
      .rcp_resp_valid_i(rcp_resp_valid_i),
      .rcp_resp_i      (rcp_resp),
      .s_valid_o       (s_valid_o),
      .s_ready_i       (s_ready_i),
      .s_o             (s_row),
      .aux_req_o       (aux_req_o),
      .aux_o           (aux),
      .aux_gnt_i       (aux_gnt_i),
      .dec_valid_o     (dec_valid_o),
      .dec_o           (dec)
  );

endmodule
