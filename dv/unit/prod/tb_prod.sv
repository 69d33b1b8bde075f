// Unit harness for bzf_prod with the packed ports flattened and one job slot driven.
module tb_prod
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic [15:0]                      target_mant_i,
  input  logic [7:0]                       target_exp_i,
  input  logic                             p_valid_i,
  output logic                             p_ready_o,
  input  logic [$bits(p_start_t)-1:0]      p_i,
  output logic                             pass_req_o,
  output logic [AGE_W-1:0]                 pass_age_o,
  input  logic                             pass_gnt_i,
  output logic                             pass_done_o,
  output logic                             issue_valid_o,
  input  logic                             issue_ready_i,
  output logic [$bits(arr_issue_t)-1:0]    issue_o,
  input  logic                             lane_valid_i,
  output logic                             lane_ready_o,
  input  logic [$bits(arr_lane_res_t)-1:0] lane_i,
  output logic                             hrd_req_o,
  output logic [$bits(hrow_addr_t)-1:0]    hrd_addr_o,
  input  logic                             hrd_gnt_i,
  input  logic                             hrd_rvalid_i,
  input  logic [$bits(hrow_t)-1:0]         hrd_rdata_i,
  output logic                             aux_req_o,
  output logic [$bits(aux_req_t)-1:0]      aux_o,
  input  logic                             aux_gnt_i,
  input  logic                             aux_rvalid_i,
  input  logic [$bits(krow_t)-1:0]         aux_rdata_i,
  output logic                             rcp_valid_o,
  input  logic                             rcp_ready_i,
  output logic [$bits(rcp_req_t)-1:0]      rcp_o,
  input  logic                             rcp_resp_valid_i,
  input  logic [$bits(rcp_resp_t)-1:0]     rcp_resp_i,
  input  logic                             wr_space_i,
  output logic                             w_valid_o,
  input  logic                             w_ready_i,
  output logic [$bits(w_beat_t)-1:0]       w_o,
  output logic                             done_valid_o,
  output logic [$bits(sb_t)-1:0]           done_o
);

  // BUILD, read by the test
  localparam int unsigned LAYERS = NUM_LAYER;
  localparam int unsigned LANES = NUM_LANE;
  localparam int unsigned ANTENNAS = NUM_ANT;
  localparam int unsigned CARRIERS = NUM_CAR;
  localparam int unsigned CONTEXTS = NUM_CTX;
  localparam int unsigned DATA_WIDTH = AXI_DW;

  // every job slot carries the same target
  job_table_t    jobs;
  arr_issue_t    issue;
  hrow_addr_t    hrd_addr;
  aux_req_t      aux;
  rcp_req_t      rcp;
  w_beat_t       w_beat;
  sb_t           done;

  always_comb begin
    jobs = '0;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned j = 0; j < NUM_JSLOT; j++) begin
        jobs[c][j].target_mant = target_mant_i;
        jobs[c][j].target_exp  = target_exp_i;
      end
    end
  end

  bzf_prod u_prod (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .jobs_i           (jobs),
    .p_valid_i        (p_valid_i),
    .p_ready_o        (p_ready_o),
    .p_i              (p_start_t'(p_i)),
    .pass_req_o       (pass_req_o),
    .pass_age_o       (pass_age_o),
    .pass_gnt_i       (pass_gnt_i),
    .pass_done_o      (pass_done_o),
    .issue_valid_o    (issue_valid_o),
    .issue_ready_i    (issue_ready_i),
    .issue_o          (issue),
    .lane_valid_i     (lane_valid_i),
    .lane_ready_o     (lane_ready_o),
    .lane_i           (arr_lane_res_t'(lane_i)),
    .hrd_req_o        (hrd_req_o),
    .hrd_addr_o       (hrd_addr),
    .hrd_gnt_i        (hrd_gnt_i),
    .hrd_rvalid_i     (hrd_rvalid_i),
    .hrd_rdata_i      (hrow_t'(hrd_rdata_i)),
    .aux_req_o        (aux_req_o),
    .aux_o            (aux),
    .aux_gnt_i        (aux_gnt_i),
    .aux_rvalid_i     (aux_rvalid_i),
    .aux_rdata_i      (krow_t'(aux_rdata_i)),
    .rcp_valid_o      (rcp_valid_o),
    .rcp_ready_i      (rcp_ready_i),
    .rcp_o            (rcp),
    .rcp_resp_valid_i (rcp_resp_valid_i),
    .rcp_resp_i       (rcp_resp_t'(rcp_resp_i)),
    .wr_space_i       (wr_space_i),
    .w_valid_o        (w_valid_o),
    .w_ready_i        (w_ready_i),
    .w_o              (w_beat),
    .done_valid_o     (done_valid_o),
    .done_o           (done)
  );

  assign issue_o    = issue;
  assign hrd_addr_o = hrd_addr;
  assign aux_o      = aux;
  assign rcp_o      = rcp;
  assign w_o        = w_beat;
  assign done_o     = done;

endmodule
