// Unit harness for bzf_neu with the packed ports flattened.
module tb_neu
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          s_valid_i,
  output logic                          s_ready_o,
  input  logic [$bits(s_row_t)-1:0]     s_i,
  output logic                          pass_req_o,
  output logic [AGE_W-1:0]              pass_age_o,
  input  logic                          pass_gnt_i,
  output logic                          pass_done_o,
  output logic                          issue_valid_o,
  input  logic                          issue_ready_i,
  output logic [$bits(arr_issue_t)-1:0] issue_o,
  input  logic                          lane_valid_i,
  output logic                          lane_ready_o,
  input  logic [$bits(arr_lane_res_t)-1:0] lane_i,
  output logic                          rcp_valid_o,
  input  logic                          rcp_ready_i,
  output logic [$bits(rcp_req_t)-1:0]   rcp_o,
  input  logic                          rcp_resp_valid_i,
  input  logic [$bits(rcp_resp_t)-1:0]  rcp_resp_i,
  output logic                          aux_req_o,
  output logic [$bits(aux_req_t)-1:0]   aux_o,
  input  logic                          aux_gnt_i,
  output logic                          done_valid_o,
  output logic [$bits(sb_t)-1:0]        done_o
);

  // BUILD, read by the test
  localparam int unsigned LAYERS = NUM_LAYER;
  localparam int unsigned LANES = NUM_LANE;
  localparam int unsigned ANTENNAS = NUM_ANT;
  localparam int unsigned CARRIERS = NUM_CAR;
  localparam int unsigned CONTEXTS = NUM_CTX;

  arr_issue_t issue;
  rcp_req_t   rcp;
  aux_req_t   aux;
  sb_t        done;

  bzf_neu u_neu (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_valid_i        (s_valid_i),
    .s_ready_o        (s_ready_o),
    .s_i              (s_row_t'(s_i)),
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
    .rcp_valid_o      (rcp_valid_o),
    .rcp_ready_i      (rcp_ready_i),
    .rcp_o            (rcp),
    .rcp_resp_valid_i (rcp_resp_valid_i),
    .rcp_resp_i       (rcp_resp_t'(rcp_resp_i)),
    .aux_req_o        (aux_req_o),
    .aux_o            (aux),
    .aux_gnt_i        (aux_gnt_i),
    .done_valid_o     (done_valid_o),
    .done_o           (done)
  );

  assign issue_o = issue;
  assign rcp_o   = rcp;
  assign aux_o   = aux;
  assign done_o  = done;

endmodule
