// Unit harness for bzf_prod and a bare bzf_prod_col, with packed ports flattened.
module tb_prod
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  localparam int unsigned COL_BANKS = 6,  // as in bzf_prod
  localparam int unsigned SHIFT_W = 13,
  localparam int unsigned BANK_W = $clog2(COL_BANKS),
  localparam int unsigned COL_CNT_W = $clog2(NUM_LAYER + 1)
) (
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
  output logic [$bits(sb_t)-1:0]           done_o,

  // bare column unit
  input  logic                             col_start_i,
  input  logic                             col_run_i,
  input  logic                             col_lane_valid_i,
  output logic                             col_lane_ready_o,
  input  logic [$bits(arr_lane_res_t)-1:0] col_lane_i,
  output logic [COL_CNT_W-1:0]             col_cap_col_o,
  input  logic                             col_scale_valid_i,
  input  logic [BANK_W-1:0]                col_scale_bank_i,
  input  logic                             col_scale_zero_i,
  input  logic [RECIP_W-1:0]               col_scale_mant_i,
  input  logic [SHIFT_W-1:0]               col_scale_exp_i,
  output logic                             col_beat_valid_o,
  input  logic                             col_beat_ready_i,
  output logic                             col_beat_last_o,
  output logic [AXI_DW-1:0]                col_beat_data_o
);

  // BUILD, read by the test
  localparam int unsigned LAYERS = NUM_LAYER;
  localparam int unsigned LANES = NUM_LANE;
  localparam int unsigned ANTENNAS = NUM_ANT;
  localparam int unsigned CARRIERS = NUM_CAR;
  localparam int unsigned CONTEXTS = NUM_CTX;
  localparam int unsigned DATA_WIDTH = AXI_DW;
  localparam int unsigned COLUMN_BANKS = COL_BANKS;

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

  // BARE COLUMN UNIT
  bzf_prod_col #(
      .NBANK(COL_BANKS),
      .SH_W (SHIFT_W),
      .CHUNK(4)
  ) u_col (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (col_start_i),
    .run_i        (col_run_i),
    .lane_valid_i (col_lane_valid_i),
    .lane_ready_o (col_lane_ready_o),
    .lane_i       (arr_lane_res_t'(col_lane_i)),
    .cap_col_o    (col_cap_col_o),
    .pow_bank_i   ('0),
    .pow_chunk_i  ('0),
    .pow_entries_o(),
    .eseg_bank_i  ('0),
    .eseg_o       (),
    .scale_valid_i(col_scale_valid_i),
    .scale_bank_i (col_scale_bank_i),
    .scale_zero_i (col_scale_zero_i),
    .scale_mant_i (col_scale_mant_i),
    .scale_exp_i  (col_scale_exp_i),
    .beat_valid_o (col_beat_valid_o),
    .beat_ready_i (col_beat_ready_i),
    .beat_last_o  (col_beat_last_o),
    .beat_data_o  (col_beat_data_o)
  );

endmodule
