// Test harness of the register file with flat ports.
module tb_regs
  import bzf_pkg::*;
#(
  parameter int unsigned CARRIERS = bzf_cfg_pkg::NUM_CAR,
  parameter int unsigned ANTENNAS = bzf_cfg_pkg::NUM_ANT,
  parameter int unsigned LAYERS = bzf_cfg_pkg::NUM_LAYER,
  parameter int unsigned LANES = bzf_cfg_pkg::NUM_LANE,
  parameter int unsigned DATA_W = bzf_cfg_pkg::AXI_DW
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // AXI4-Lite, named as the bus driver expects
  input  logic                       s_axil_awvalid,
  output logic                       s_axil_awready,
  input  logic [15:0]                s_axil_awaddr,
  input  logic [2:0]                 s_axil_awprot,
  input  logic                       s_axil_wvalid,
  output logic                       s_axil_wready,
  input  logic [31:0]                s_axil_wdata,
  input  logic [3:0]                 s_axil_wstrb,
  output logic                       s_axil_bvalid,
  input  logic                       s_axil_bready,
  output logic [1:0]                 s_axil_bresp,
  input  logic                       s_axil_arvalid,
  output logic                       s_axil_arready,
  input  logic [15:0]                s_axil_araddr,
  input  logic [2:0]                 s_axil_arprot,
  output logic                       s_axil_rvalid,
  input  logic                       s_axil_rready,
  output logic [31:0]                s_axil_rdata,
  output logic [1:0]                 s_axil_rresp,

  // configuration per carrier
  output logic [CARRIERS-1:0]        cfg_enable_o,
  output logic [CARRIERS*PAGE_W-1:0] cfg_win_base_o,
  output logic [CARRIERS*PAGE_W-1:0] cfg_win_limit_o,
  output logic [CARRIERS*ADDR_W-1:0] cfg_bank0_o,
  output logic [CARRIERS*ADDR_W-1:0] cfg_bank1_o,
  output logic [CARRIERS*SUB_W-1:0]  cfg_nsub_o,
  output logic [CARRIERS*8-1:0]      cfg_share_array_o,
  output logic [CARRIERS*8-1:0]      cfg_share_exact_o,
  output logic [CARRIERS*THR_W-1:0]  cfg_thr1_o,
  output logic [CARRIERS*THR_W-1:0]  cfg_thr2_o,
  output logic [CARRIERS*THR_W-1:0]  cfg_thr3_o,
  output logic [CARRIERS*16-1:0]     cfg_sigma2_mant_o,
  output logic [CARRIERS*8-1:0]      cfg_sigma2_exp_o,
  output logic [CARRIERS*16-1:0]     cfg_target_mant_o,
  output logic [CARRIERS*8-1:0]      cfg_target_exp_o,
  output logic [CARRIERS-1:0]        win_commit_o,
  output logic [31:0]                time_o,

  // ring heads
  output logic [CARRIERS-1:0]        ring_valid_o,
  output logic [CARRIERS*ADDR_W-1:0] ring_h_base_o,
  output logic [CARRIERS*ADDR_W-1:0] ring_exp_base_o,
  output logic [CARRIERS*ADDR_W-1:0] ring_stat_base_o,
  output logic [CARRIERS*32-1:0]     ring_deadline_o,
  output logic [CARRIERS*32-1:0]     ring_tag_o,
  input  logic [CARRIERS-1:0]        ring_pop_i,
  input  logic [CARRIERS-1:0]        ring_flush_i,

  // events
  input  logic                       job_take_valid_i,
  input  logic [CAR_W-1:0]           job_take_car_i,
  input  logic                       job_take_jslot_i,
  input  logic [31:0]                job_take_tag_i,
  input  logic                       res_valid_i,
  input  logic [CAR_W-1:0]           res_car_i,
  input  logic                       res_jslot_i,
  input  logic [SUB_W-1:0]           res_sub_i,
  input  logic [1:0]                 res_result_i,
  input  logic [2:0]                 res_cause_i,
  input  logic                       job_end_valid_i,
  input  logic [CAR_W-1:0]           job_end_car_i,
  input  logic                       job_end_jslot_i,
  input  logic                       job_end_flipped_i,
  input  logic [2:0]                 job_end_cause_i,
  input  logic [15:0]                job_end_slot_num_i,

  // status inputs
  input  logic [CARRIERS-1:0]        status_enabled_i,
  input  logic [CARRIERS-1:0]        status_idle_i,
  input  logic [CARRIERS-1:0]        status_busy_i,
  input  logic [CARRIERS-1:0]        commit_pending_i,
  input  logic [CARRIERS-1:0]        bank_sel_i,
  input  logic [CARRIERS-1:0]        fetch_quiet_i,
  input  logic [CARRIERS-1:0]        wr_quiet_i,
  input  logic [CARRIERS*5-1:0]      err_sched_i,
  input  logic [CARRIERS*5-1:0]      err_fetch_i,
  input  logic [CARRIERS*5-1:0]      err_wr_i,
  output logic                       irq_o
);

  cfg_table_t                  cfg;
  desc_t [CARRIERS-1:0]        ring_desc;
  job_take_t                   job_take;
  res_evt_t                    res;
  job_end_t                    job_end;
  logic [CARRIERS-1:0]         job_end_valid;
  job_end_t [CARRIERS-1:0]     job_end_vec;
  sched_status_t [CARRIERS-1:0] sched_status;
  err_vec_t                    err_sched;
  err_vec_t                    err_fetch;
  err_vec_t                    err_wr;

  // EVENT PACKING
  assign job_take.car      = job_take_car_i;
  assign job_take.jslot    = job_take_jslot_i;
  assign job_take.tag      = job_take_tag_i;
  assign res.car           = res_car_i;
  assign res.jslot         = res_jslot_i;
  assign res.sub           = res_sub_i;
  assign res.result        = result_e'(res_result_i);
  assign res.cause         = cause_e'(res_cause_i);
  assign job_end.car       = job_end_car_i;
  assign job_end.jslot     = job_end_jslot_i;
  assign job_end.flipped   = job_end_flipped_i;
  assign job_end.cause     = cause_e'(job_end_cause_i);
  assign job_end.slot_num  = job_end_slot_num_i;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_end
    assign job_end_valid[c] = job_end_valid_i && (job_end.car == car_t'(c));
    assign job_end_vec[c]   = job_end;
  end

  for (genvar car = 0; car < CARRIERS; car++) begin : g_car
    assign sched_status[car].enabled = status_enabled_i[car];
    assign sched_status[car].idle    = status_idle_i[car];
    assign sched_status[car].busy    = status_busy_i[car];
    assign err_sched[car]            = err_sched_i[car*5+:5];
    assign err_fetch[car]            = err_fetch_i[car*5+:5];
    assign err_wr[car]               = err_wr_i[car*5+:5];

    assign cfg_enable_o[car]                  = cfg[car].enable;
    assign cfg_win_base_o[car*PAGE_W+:PAGE_W]  = cfg[car].win_base;
    assign cfg_win_limit_o[car*PAGE_W+:PAGE_W] = cfg[car].win_limit;
    assign cfg_bank0_o[car*ADDR_W+:ADDR_W]     = cfg[car].bank0;
    assign cfg_bank1_o[car*ADDR_W+:ADDR_W]     = cfg[car].bank1;
    assign cfg_nsub_o[car*SUB_W+:SUB_W]        = cfg[car].nsub;
    assign cfg_share_array_o[car*8+:8]         = cfg[car].share_array;
    assign cfg_share_exact_o[car*8+:8]         = cfg[car].share_exact;
    assign cfg_thr1_o[car*THR_W+:THR_W]        = cfg[car].thr1;
    assign cfg_thr2_o[car*THR_W+:THR_W]        = cfg[car].thr2;
    assign cfg_thr3_o[car*THR_W+:THR_W]        = cfg[car].thr3;
    assign cfg_sigma2_mant_o[car*16+:16]       = cfg[car].sigma2_mant;
    assign cfg_sigma2_exp_o[car*8+:8]          = cfg[car].sigma2_exp;
    assign cfg_target_mant_o[car*16+:16]       = cfg[car].target_mant;
    assign cfg_target_exp_o[car*8+:8]          = cfg[car].target_exp;

    assign ring_h_base_o[car*ADDR_W+:ADDR_W]    = ring_desc[car].h_base;
    assign ring_exp_base_o[car*ADDR_W+:ADDR_W]  = ring_desc[car].exp_base;
    assign ring_stat_base_o[car*ADDR_W+:ADDR_W] = ring_desc[car].stat_base;
    assign ring_deadline_o[car*32+:32]          = ring_desc[car].deadline;
    assign ring_tag_o[car*32+:32]               = ring_desc[car].tag;
  end

  bzf_regs u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axil_awvalid_i (s_axil_awvalid),
    .s_axil_awready_o (s_axil_awready),
    .s_axil_awaddr_i  (s_axil_awaddr),
    .s_axil_awprot_i  (s_axil_awprot),
    .s_axil_wvalid_i  (s_axil_wvalid),
    .s_axil_wready_o  (s_axil_wready),
    .s_axil_wdata_i   (s_axil_wdata),
    .s_axil_wstrb_i   (s_axil_wstrb),
    .s_axil_bvalid_o  (s_axil_bvalid),
    .s_axil_bready_i  (s_axil_bready),
    .s_axil_bresp_o   (s_axil_bresp),
    .s_axil_arvalid_i (s_axil_arvalid),
    .s_axil_arready_o (s_axil_arready),
    .s_axil_araddr_i  (s_axil_araddr),
    .s_axil_arprot_i  (s_axil_arprot),
    .s_axil_rvalid_o  (s_axil_rvalid),
    .s_axil_rready_i  (s_axil_rready),
    .s_axil_rdata_o   (s_axil_rdata),
    .s_axil_rresp_o   (s_axil_rresp),
    .cfg_o            (cfg),
    .win_commit_o     (win_commit_o),
    .time_o           (time_o),
    .ring_valid_o     (ring_valid_o),
    .ring_desc_o      (ring_desc),
    .ring_pop_i       (ring_pop_i),
    .ring_flush_i     (ring_flush_i),
    .job_take_valid_i (job_take_valid_i),
    .job_take_i       (job_take),
    .res_valid_i      (res_valid_i),
    .res_i            (res),
    .job_end_valid_i  (job_end_valid),
    .job_end_i        (job_end_vec),
    .sched_status_i   (sched_status),
    .commit_pending_i (commit_pending_i),
    .bank_sel_i       (bank_sel_i),
    .fetch_quiet_i    (fetch_quiet_i),
    .wr_quiet_i       (wr_quiet_i),
    .err_sched_i      (err_sched),
    .err_fetch_i      (err_fetch),
    .err_wr_i         (err_wr),
    .irq_o            (irq_o)
  );

endmodule
