// Zero-forcing precoding-weight engine, top level.
module bzf_top
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // AXI4-Lite subordinate
  input  logic        s_axil_awvalid_i,
  output logic        s_axil_awready_o,
  input  logic [15:0] s_axil_awaddr_i,
  input  logic [ 2:0] s_axil_awprot_i,
  input  logic        s_axil_wvalid_i,
  output logic        s_axil_wready_o,
  input  logic [31:0] s_axil_wdata_i,
  input  logic [ 3:0] s_axil_wstrb_i,
  output logic        s_axil_bvalid_o,
  input  logic        s_axil_bready_i,
  output logic [ 1:0] s_axil_bresp_o,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  input  logic [15:0] s_axil_araddr_i,
  input  logic [ 2:0] s_axil_arprot_i,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,
  output logic [31:0] s_axil_rdata_o,
  output logic [ 1:0] s_axil_rresp_o,

  // AXI4 manager
  output logic                m_axi_awvalid_o,
  input  logic                m_axi_awready_i,
  output logic [AXI_ID_W-1:0] m_axi_awid_o,
  output logic [  ADDR_W-1:0] m_axi_awaddr_o,
  output logic [         7:0] m_axi_awlen_o,
  output logic [         2:0] m_axi_awsize_o,
  output logic [         1:0] m_axi_awburst_o,
  output logic                m_axi_awlock_o,
  output logic [         3:0] m_axi_awcache_o,
  output logic [         2:0] m_axi_awprot_o,
  output logic                m_axi_wvalid_o,
  input  logic                m_axi_wready_i,
  output logic [  AXI_DW-1:0] m_axi_wdata_o,
  output logic [AXI_DW/8-1:0] m_axi_wstrb_o,
  output logic                m_axi_wlast_o,
  input  logic                m_axi_bvalid_i,
  output logic                m_axi_bready_o,
  input  logic [AXI_ID_W-1:0] m_axi_bid_i,
  input  logic [         1:0] m_axi_bresp_i,
  output logic                m_axi_arvalid_o,
  input  logic                m_axi_arready_i,
  output logic [AXI_ID_W-1:0] m_axi_arid_o,
  output logic [  ADDR_W-1:0] m_axi_araddr_o,
  output logic [         7:0] m_axi_arlen_o,
  output logic [         2:0] m_axi_arsize_o,
  output logic [         1:0] m_axi_arburst_o,
  output logic                m_axi_arlock_o,
  output logic [         3:0] m_axi_arcache_o,
  output logic [         2:0] m_axi_arprot_o,
  input  logic                m_axi_rvalid_i,
  output logic                m_axi_rready_o,
  input  logic [AXI_ID_W-1:0] m_axi_rid_i,
  input  logic [  AXI_DW-1:0] m_axi_rdata_i,
  input  logic [         1:0] m_axi_rresp_i,
  input  logic                m_axi_rlast_i,

  // slot timing and commit
  input  logic               slot_strobe_i,
  input  logic [       15:0] slot_num_i,
  output logic [NUM_CAR-1:0] bank_sel_o,
  output logic               irq_o
);

  `include "bzf_assert.svh"

  // REGISTERS AND RINGS
  cfg_table_t                        cfg;
  logic          [      NUM_CAR-1:0] win_commit;
  logic          [             31:0] time_count;
  logic          [      NUM_CAR-1:0] ring_valid;
  desc_t         [      NUM_CAR-1:0] ring_desc;
  logic          [      NUM_CAR-1:0] ring_pop;
  logic          [      NUM_CAR-1:0] ring_flush;

  // JOBS AND STATUS
  job_table_t                        jobs;
  logic                              job_take_valid;
  job_take_t                         job_take;
  sched_status_t [      NUM_CAR-1:0] sched_status;
  err_vec_t                          err_sched;
  err_vec_t                          err_fetch;
  err_vec_t                          err_wr;
  logic                              res_valid;
  res_evt_t                          res;
  logic          [      NUM_CAR-1:0] job_end_valid;
  job_end_t      [      NUM_CAR-1:0] job_end;
  logic          [      NUM_CAR-1:0] commit_pending;
  logic          [      NUM_CAR-1:0] fetch_idle;
  logic          [      NUM_CAR-1:0] fetch_quiet;
  logic          [      NUM_CAR-1:0] wr_idle;
  logic          [      NUM_CAR-1:0] wr_quiet;

  // FETCH
  logic                              fill_valid;
  logic                              fill_ready;
  fill_req_t                         fill;
  logic                              fill_done_valid;
  fill_done_t                        fill_done;
  rd_fail_vec_t                      rd_fail;
  logic                              hwr_valid;
  hrow_wr_t                          hwr;

  // SCRATCHPAD
  logic          [  HRD_CLIENTS-1:0] hrd_req;
  hrow_addr_t    [  HRD_CLIENTS-1:0] hrd_addr;
  logic          [  HRD_CLIENTS-1:0] hrd_gnt;
  logic          [  HRD_CLIENTS-1:0] hrd_rvalid;
  hrow_t                             hrd_rdata;
  logic          [  AUX_CLIENTS-1:0] aux_req;
  aux_req_t      [  AUX_CLIENTS-1:0] aux;
  logic          [  AUX_CLIENTS-1:0] aux_gnt;
  logic          [  AUX_CLIENTS-1:0] aux_rvalid;
  krow_t                             aux_rdata;

  // ARRAY
  logic          [  ARR_CLIENTS-1:0] pass_req;
  age_t          [  ARR_CLIENTS-1:0] pass_age;
  logic          [  ARR_CLIENTS-1:0] pass_gnt;
  logic          [  ARR_CLIENTS-1:0] pass_done;
  logic          [  ARR_CLIENTS-1:0] issue_valid;
  arr_issue_t    [  ARR_CLIENTS-1:0] issue;
  logic                              issue_ready;
  logic                              issue_fire;
  logic                              issue_fire_q;
  logic          [  ARR_CLIENTS-1:0] tree_valid;
  arr_tree_res_t                     tree_res;
  logic          [  ARR_CLIENTS-1:0] lane_valid;
  logic          [  ARR_CLIENTS-1:0] lane_ready;
  arr_lane_res_t                     lane_res;

  // RECIPROCAL UNIT
  logic          [RECIP_CLIENTS-1:0] rcp_valid;
  logic          [RECIP_CLIENTS-1:0] rcp_ready;
  rcp_req_t      [RECIP_CLIENTS-1:0] rcp_req;
  logic          [RECIP_CLIENTS-1:0] rcp_resp_valid;
  rcp_resp_t                         rcp_resp;

  // STAGE HANDOFFS
  logic                              g_valid;
  logic                              g_ready;
  sb_t                               g_sb;
  exp_t                              g_exp;
  logic                              a_valid;
  logic                              a_ready;
  a_row_t                            a_row;
  logic                              dec_valid;
  dom_dec_t                          dec;
  logic                              s_valid;
  logic                              s_ready;
  s_row_t                            s_row;
  logic                              s_done_valid;
  sb_t                               s_done;
  logic                              c_valid;
  logic                              c_ready;
  sb_t                               c_sb;
  logic                              c_done_valid;
  sb_t                               c_done;
  logic                              c_singular;
  logic                              p_valid;
  logic                              p_ready;
  p_start_t                          p_start;
  logic                              p_done_valid;
  sb_t                               p_done;
  logic                              w_valid;
  logic                              w_ready;
  w_beat_t                           w_beat;
  logic                              wr_space;
  logic                              rec_valid;
  logic                              rec_ready;
  rec_req_t                          rec;

  // UNITS
  bzf_regs u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .cfg_o           (cfg),
    .win_commit_o    (win_commit),
    .time_o          (time_count),
    .ring_valid_o    (ring_valid),
    .ring_desc_o     (ring_desc),
    .ring_pop_i      (ring_pop),
    .ring_flush_i    (ring_flush),
    .job_take_valid_i(job_take_valid),
    .job_take_i      (job_take),
    .res_valid_i     (res_valid),
    .res_i           (res),
    .job_end_valid_i (job_end_valid),
    .job_end_i       (job_end),
    .sched_status_i  (sched_status),
    .commit_pending_i(commit_pending),
    .bank_sel_i      (bank_sel_o),
    .fetch_quiet_i   (fetch_quiet),
    .wr_quiet_i      (wr_quiet),
    .err_sched_i     (err_sched),
    .err_fetch_i     (err_fetch),
    .err_wr_i        (err_wr),
    .irq_o           (irq_o)
  );

  bzf_sched u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .time_i           (time_count),
    .ring_valid_i     (ring_valid),
    .ring_desc_i      (ring_desc),
    .ring_pop_o       (ring_pop),
    .ring_flush_o     (ring_flush),
    .jobs_o           (jobs),
    .job_take_valid_o (job_take_valid),
    .job_take_o       (job_take),
    .status_o         (sched_status),
    .err_o            (err_sched),
    .fill_valid_o     (fill_valid),
    .fill_ready_i     (fill_ready),
    .fill_o           (fill),
    .fill_done_valid_i(fill_done_valid),
    .fill_done_i      (fill_done),
    .fetch_idle_i     (fetch_idle),
    .rd_fail_i        (rd_fail),
    .g_valid_o        (g_valid),
    .g_ready_i        (g_ready),
    .g_sb_o           (g_sb),
    .g_exp_o          (g_exp),
    .arr_issue_fire_i (issue_fire_q),
    .dec_valid_i      (dec_valid),
    .dec_i            (dec),
    .s_done_valid_i   (s_done_valid),
    .s_done_i         (s_done),
    .c_valid_o        (c_valid),
    .c_ready_i        (c_ready),
    .c_sb_o           (c_sb),
    .c_done_valid_i   (c_done_valid),
    .c_done_i         (c_done),
    .c_singular_i     (c_singular),
    .p_valid_o        (p_valid),
    .p_ready_i        (p_ready),
    .p_o              (p_start),
    .p_done_valid_i   (p_done_valid),
    .p_done_i         (p_done),
    .rec_valid_o      (rec_valid),
    .rec_ready_i      (rec_ready),
    .rec_o            (rec),
    .job_end_valid_i  (job_end_valid),
    .job_end_i        (job_end),
    .err_wr_i         (err_wr),
    .wr_idle_i        (wr_idle)
  );

  bzf_fetch u_fetch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .jobs_i           (jobs),
    .win_commit_i     (win_commit),
    .fill_valid_i     (fill_valid),
    .fill_ready_o     (fill_ready),
    .fill_i           (fill),
    .fill_done_valid_o(fill_done_valid),
    .fill_done_o      (fill_done),
    .idle_o           (fetch_idle),
    .quiet_o          (fetch_quiet),
    .err_o            (err_fetch),
    .rd_fail_o        (rd_fail),
    .hwr_valid_o      (hwr_valid),
    .hwr_o            (hwr),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arsize_o   (m_axi_arsize_o),
    .m_axi_arburst_o  (m_axi_arburst_o),
    .m_axi_arlock_o   (m_axi_arlock_o),
    .m_axi_arcache_o  (m_axi_arcache_o),
    .m_axi_arprot_o   (m_axi_arprot_o),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .m_axi_rid_i      (m_axi_rid_i),
    .m_axi_rdata_i    (m_axi_rdata_i),
    .m_axi_rresp_i    (m_axi_rresp_i),
    .m_axi_rlast_i    (m_axi_rlast_i)
  );

  bzf_scratch u_scratch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .hwr_valid_i (hwr_valid),
    .hwr_i       (hwr),
    .hrd_req_i   (hrd_req),
    .hrd_addr_i  (hrd_addr),
    .hrd_gnt_o   (hrd_gnt),
    .hrd_rvalid_o(hrd_rvalid),
    .hrd_rdata_o (hrd_rdata),
    .aux_req_i   (aux_req),
    .aux_i       (aux),
    .aux_gnt_o   (aux_gnt),
    .aux_rvalid_o(aux_rvalid),
    .aux_rdata_o (aux_rdata)
  );

  bzf_array u_array (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pass_req_i   (pass_req),
    .pass_age_i   (pass_age),
    .pass_gnt_o   (pass_gnt),
    .pass_done_i  (pass_done),
    .issue_valid_i(issue_valid),
    .issue_i      (issue),
    .issue_ready_o(issue_ready),
    .issue_fire_o (issue_fire),
    .tree_valid_o (tree_valid),
    .tree_o       (tree_res),
    .lane_valid_o (lane_valid),
    .lane_ready_i (lane_ready),
    .lane_o       (lane_res)
  );

  bzf_recip u_recip (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (rcp_valid),
    .req_ready_o (rcp_ready),
    .req_i       (rcp_req),
    .resp_valid_o(rcp_resp_valid),
    .resp_o      (rcp_resp)
  );

  bzf_gram u_gram (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .jobs_i       (jobs),
    .g_valid_i    (g_valid),
    .g_ready_o    (g_ready),
    .g_sb_i       (g_sb),
    .g_exp_i      (g_exp),
    .pass_req_o   (pass_req[ARR_GRAM]),
    .pass_age_o   (pass_age[ARR_GRAM]),
    .pass_gnt_i   (pass_gnt[ARR_GRAM]),
    .pass_done_o  (pass_done[ARR_GRAM]),
    .issue_valid_o(issue_valid[ARR_GRAM]),
    .issue_ready_i(issue_ready),
    .issue_o      (issue[ARR_GRAM]),
    .tree_valid_i (tree_valid[ARR_GRAM]),
    .tree_i       (tree_res),
    .hrd_req_o    (hrd_req[HRD_GRAM]),
    .hrd_addr_o   (hrd_addr[HRD_GRAM]),
    .hrd_gnt_i    (hrd_gnt[HRD_GRAM]),
    .hrd_rvalid_i (hrd_rvalid[HRD_GRAM]),
    .hrd_rdata_i  (hrd_rdata),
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
    .rcp_valid_o     (rcp_valid[RCP_DOM]),
    .rcp_ready_i     (rcp_ready[RCP_DOM]),
    .rcp_o           (rcp_req[RCP_DOM]),
    .rcp_resp_valid_i(rcp_resp_valid[RCP_DOM]),
    .rcp_resp_i      (rcp_resp),
    .s_valid_o       (s_valid),
    .s_ready_i       (s_ready),
    .s_o             (s_row),
    .aux_req_o       (aux_req[AUX_DOM]),
    .aux_o           (aux[AUX_DOM]),
    .aux_gnt_i       (aux_gnt[AUX_DOM]),
    .dec_valid_o     (dec_valid),
    .dec_o           (dec)
  );

  bzf_neu u_neu (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_valid_i       (s_valid),
    .s_ready_o       (s_ready),
    .s_i             (s_row),
    .pass_req_o      (pass_req[ARR_NEU]),
    .pass_age_o      (pass_age[ARR_NEU]),
    .pass_gnt_i      (pass_gnt[ARR_NEU]),
    .pass_done_o     (pass_done[ARR_NEU]),
    .issue_valid_o   (issue_valid[ARR_NEU]),
    .issue_ready_i   (issue_ready),
    .issue_o         (issue[ARR_NEU]),
    .lane_valid_i    (lane_valid[ARR_NEU]),
    .lane_ready_o    (lane_ready[ARR_NEU]),
    .lane_i          (lane_res),
    .rcp_valid_o     (rcp_valid[RCP_NEU]),
    .rcp_ready_i     (rcp_ready[RCP_NEU]),
    .rcp_o           (rcp_req[RCP_NEU]),
    .rcp_resp_valid_i(rcp_resp_valid[RCP_NEU]),
    .rcp_resp_i      (rcp_resp),
    .aux_req_o       (aux_req[AUX_NEU]),
    .aux_o           (aux[AUX_NEU]),
    .aux_gnt_i       (aux_gnt[AUX_NEU]),
    .done_valid_o    (s_done_valid),
    .done_o          (s_done)
  );

  bzf_chol u_chol (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .c_valid_i       (c_valid),
    .c_ready_o       (c_ready),
    .c_sb_i          (c_sb),
    .aux_req_o       (aux_req[AUX_CHOL]),
    .aux_o           (aux[AUX_CHOL]),
    .aux_gnt_i       (aux_gnt[AUX_CHOL]),
    .aux_rvalid_i    (aux_rvalid[AUX_CHOL]),
    .aux_rdata_i     (aux_rdata),
    .rcp_valid_o     (rcp_valid[RCP_CHOL]),
    .rcp_ready_i     (rcp_ready[RCP_CHOL]),
    .rcp_o           (rcp_req[RCP_CHOL]),
    .rcp_resp_valid_i(rcp_resp_valid[RCP_CHOL]),
    .rcp_resp_i      (rcp_resp),
    .done_valid_o    (c_done_valid),
    .done_o          (c_done),
    .done_singular_o (c_singular)
  );

  bzf_prod u_prod (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .jobs_i          (jobs),
    .p_valid_i       (p_valid),
    .p_ready_o       (p_ready),
    .p_i             (p_start),
    .pass_req_o      (pass_req[ARR_PROD]),
    .pass_age_o      (pass_age[ARR_PROD]),
    .pass_gnt_i      (pass_gnt[ARR_PROD]),
    .pass_done_o     (pass_done[ARR_PROD]),
    .issue_valid_o   (issue_valid[ARR_PROD]),
    .issue_ready_i   (issue_ready),
    .issue_o         (issue[ARR_PROD]),
    .lane_valid_i    (lane_valid[ARR_PROD]),
    .lane_ready_o    (lane_ready[ARR_PROD]),
    .lane_i          (lane_res),
    .hrd_req_o       (hrd_req[HRD_PROD]),
    .hrd_addr_o      (hrd_addr[HRD_PROD]),
    .hrd_gnt_i       (hrd_gnt[HRD_PROD]),
    .hrd_rvalid_i    (hrd_rvalid[HRD_PROD]),
    .hrd_rdata_i     (hrd_rdata),
    .aux_req_o       (aux_req[AUX_PROD]),
    .aux_o           (aux[AUX_PROD]),
    .aux_gnt_i       (aux_gnt[AUX_PROD]),
    .aux_rvalid_i    (aux_rvalid[AUX_PROD]),
    .aux_rdata_i     (aux_rdata),
    .rcp_valid_o     (rcp_valid[RCP_PROD]),
    .rcp_ready_i     (rcp_ready[RCP_PROD]),
    .rcp_o           (rcp_req[RCP_PROD]),
    .rcp_resp_valid_i(rcp_resp_valid[RCP_PROD]),
    .rcp_resp_i      (rcp_resp),
    .wr_space_i      (wr_space),
    .w_valid_o       (w_valid),
    .w_ready_i       (w_ready),
    .w_o             (w_beat),
    .done_valid_o    (p_done_valid),
    .done_o          (p_done)
  );

  bzf_wr u_wr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg),
    .jobs_i          (jobs),
    .time_i          (time_count),
    .win_commit_i    (win_commit),
    .w_valid_i       (w_valid),
    .w_ready_o       (w_ready),
    .w_i             (w_beat),
    .wr_space_o      (wr_space),
    .rec_valid_i     (rec_valid),
    .rec_ready_o     (rec_ready),
    .rec_i           (rec),
    .slot_strobe_i   (slot_strobe_i),
    .slot_num_i      (slot_num_i),
    .bank_sel_o      (bank_sel_o),
    .commit_pending_o(commit_pending),
    .idle_o          (wr_idle),
    .quiet_o         (wr_quiet),
    .res_valid_o     (res_valid),
    .res_o           (res),
    .job_end_valid_o (job_end_valid),
    .job_end_o       (job_end),
    .err_o           (err_wr),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awlock_o  (m_axi_awlock_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i)
  );

  // ISSUE STROBE TO THE ADMISSION DEFICITS
  // The strobe is combinational in the array and the deficit update behind it
  // is deep, so the joined path missed the clock. It is registered here, and
  // every issue still adds its gain, one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_fire_q <= 1'b0;
    end else begin
      issue_fire_q <= issue_fire;
    end
  end

  // Gram issues tree-mode passes only, so it never takes a lane result.
  assign lane_ready[ARR_GRAM] = 1'b0;

  // TOP-LEVEL CHECKS
  `BZF_ASSERT(a_gram_no_lane_result, !lane_valid[ARR_GRAM])
  `BZF_ASSERT_KNOWN(a_bank_sel_known, bank_sel_o)
  `BZF_ASSERT_KNOWN(a_irq_known, irq_o)
  `BZF_ASSERT(a_bank_sel_only_at_strobe, (bank_sel_o != $past(bank_sel_o)) |-> $past(slot_strobe_i))

endmodule
