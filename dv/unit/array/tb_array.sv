// Unit harness of the MAC array with the struct ports flattened to vectors.
module tb_array
  import bzf_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic [ARR_CLIENTS-1:0]                    pass_req_i,
  input  logic [ARR_CLIENTS*AGE_W-1:0]              pass_age_i,
  output logic [ARR_CLIENTS-1:0]                    pass_gnt_o,
  input  logic [ARR_CLIENTS-1:0]                    pass_done_i,
  input  logic [ARR_CLIENTS-1:0]                    issue_valid_i,
  input  logic [ARR_CLIENTS*$bits(arr_issue_t)-1:0] issue_i,
  output logic                                      issue_ready_o,
  output logic                                      issue_fire_o,
  output logic [ARR_CLIENTS-1:0]                    tree_valid_o,
  output logic [$bits(arr_tree_res_t)-1:0]          tree_o,
  output logic [ARR_CLIENTS-1:0]                    lane_valid_o,
  input  logic [ARR_CLIENTS-1:0]                    lane_ready_i,
  output logic [$bits(arr_lane_res_t)-1:0]          lane_o
);

  age_t [ARR_CLIENTS-1:0]       pass_age;
  arr_issue_t [ARR_CLIENTS-1:0] issue;
  arr_tree_res_t                tree_res;
  arr_lane_res_t                lane_res;

  assign pass_age = pass_age_i;
  assign issue    = issue_i;
  assign tree_o   = tree_res;
  assign lane_o   = lane_res;

  bzf_array u_array (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pass_req_i    (pass_req_i),
    .pass_age_i    (pass_age),
    .pass_gnt_o    (pass_gnt_o),
    .pass_done_i   (pass_done_i),
    .issue_valid_i (issue_valid_i),
    .issue_i       (issue),
    .issue_ready_o (issue_ready_o),
    .issue_fire_o  (issue_fire_o),
    .tree_valid_o  (tree_valid_o),
    .tree_o        (tree_res),
    .lane_valid_o  (lane_valid_o),
    .lane_ready_i  (lane_ready_i),
    .lane_o        (lane_res)
  );

endmodule
