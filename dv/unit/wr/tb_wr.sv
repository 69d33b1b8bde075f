// Unit harness for the writer with flattened job, beat and event fields.
module tb_wr
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // BUILD
  output logic [15:0]                       build_sub_beats_o,
  output logic [31:0]                       time_o,

  // CURRENT WINDOW AND JOB SLOTS, slot index car * 2 + jslot
  input  logic [NUM_CAR*PAGE_W-1:0]         cfg_win_base_i,
  input  logic [NUM_CAR*PAGE_W-1:0]         cfg_win_limit_i,
  input  logic [NUM_CAR-1:0]                win_commit_i,
  input  logic [NUM_CAR*2-1:0]              job_valid_i,
  input  logic [NUM_CAR*2-1:0]              job_running_i,
  input  logic [NUM_CAR*2-1:0]              job_aborted_i,
  input  logic [NUM_CAR*2*3-1:0]            job_cause_i,
  input  logic [NUM_CAR*2*SUB_W-1:0]        job_nsub_i,
  input  logic [NUM_CAR*2*ADDR_W-1:0]       job_stat_base_i,
  input  logic [NUM_CAR*2*ADDR_W-1:0]       job_bank0_i,
  input  logic [NUM_CAR*2*ADDR_W-1:0]       job_bank1_i,
  input  logic [NUM_CAR*2*32-1:0]           job_deadline_i,
  input  logic [NUM_CAR*2*32-1:0]           job_tag_i,
  input  logic [NUM_CAR*2*PAGE_W-1:0]       job_win_base_i,
  input  logic [NUM_CAR*2*PAGE_W-1:0]       job_win_limit_i,

  // WEIGHT BEATS
  input  logic                              w_valid_i,
  output logic                              w_ready_o,
  input  logic [CAR_W-1:0]                  w_car_i,
  input  logic                              w_jslot_i,
  input  logic [SUB_W-1:0]                  w_sub_i,
  input  logic                              w_last_i,
  input  logic [1:0]                        w_result_i,
  input  logic                              w_path_i,
  input  logic [2:0]                        w_terms_i,
  input  logic [2:0]                        w_cause_i,
  input  logic [RATIO_W-1:0]                w_ratio_i,
  input  logic [7:0]                        w_eout_i,
  input  logic [AXI_DW-1:0]                 w_data_i,
  output logic                              wr_space_o,

  // RECORDS
  input  logic                              rec_valid_i,
  output logic                              rec_ready_o,
  input  logic [CAR_W-1:0]                  rec_car_i,
  input  logic                              rec_jslot_i,
  input  logic [SUB_W-1:0]                  rec_sub_i,
  input  logic [1:0]                        rec_result_i,
  input  logic                              rec_path_i,
  input  logic [2:0]                        rec_terms_i,
  input  logic [2:0]                        rec_cause_i,
  input  logic [RATIO_W-1:0]                rec_ratio_i,
  input  logic [7:0]                        rec_eout_i,

  // SLOT AND EVENTS
  input  logic                              slot_strobe_i,
  input  logic [15:0]                       slot_num_i,
  output logic [NUM_CAR-1:0]                bank_sel_o,
  output logic [NUM_CAR-1:0]                commit_pending_o,
  output logic [NUM_CAR-1:0]                idle_o,
  output logic [NUM_CAR-1:0]                quiet_o,
  output logic                              res_valid_o,
  output logic [CAR_W-1:0]                  res_car_o,
  output logic                              res_jslot_o,
  output logic [SUB_W-1:0]                  res_sub_o,
  output logic [1:0]                        res_result_o,
  output logic [2:0]                        res_cause_o,
  output logic [NUM_CAR-1:0]                job_end_valid_o,
  output logic [NUM_CAR-1:0]                job_end_flipped_o,
  output logic [NUM_CAR-1:0]                job_end_jslot_o,
  output logic [NUM_CAR*3-1:0]              job_end_cause_o,
  output logic [NUM_CAR*16-1:0]             job_end_slot_o,
  output logic [NUM_CAR-1:0]                err_window_o,
  output logic [NUM_CAR-1:0]                err_bus_o,

  // AXI4 WRITE CHANNELS
  output logic                              m_axi_awvalid,
  input  logic                              m_axi_awready,
  output logic [AXI_ID_W-1:0]               m_axi_awid,
  output logic [ADDR_W-1:0]                 m_axi_awaddr,
  output logic [7:0]                        m_axi_awlen,
  output logic [2:0]                        m_axi_awsize,
  output logic [1:0]                        m_axi_awburst,
  output logic                              m_axi_awlock,
  output logic [3:0]                        m_axi_awcache,
  output logic [2:0]                        m_axi_awprot,
  output logic                              m_axi_wvalid,
  input  logic                              m_axi_wready,
  output logic [AXI_DW-1:0]                 m_axi_wdata,
  output logic [AXI_DW/8-1:0]               m_axi_wstrb,
  output logic                              m_axi_wlast,
  input  logic                              m_axi_bvalid,
  output logic                              m_axi_bready,
  input  logic [AXI_ID_W-1:0]               m_axi_bid,
  input  logic [1:0]                        m_axi_bresp
);

  cfg_table_t            cfg;
  job_table_t            jobs;
  w_beat_t               w_beat;
  rec_req_t              rec;
  res_evt_t              res;
  job_end_t [NUM_CAR-1:0] job_end;
  err_vec_t              err;
  logic [31:0]           time_q;

  assign build_sub_beats_o = 16'(SUB_BEATS);

  // TIME
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 32'd1;
    end
  end

  assign time_o = time_q;

  // STRUCTS FROM FIELDS
  always_comb begin
    cfg  = '0;
    jobs = '0;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      cfg[c].win_base  = cfg_win_base_i[c*PAGE_W+:PAGE_W];
      cfg[c].win_limit = cfg_win_limit_i[c*PAGE_W+:PAGE_W];
      for (int unsigned j = 0; j < 2; j++) begin
        automatic int unsigned s = c * 2 + j;
        jobs[c][j].valid     = job_valid_i[s];
        jobs[c][j].running   = job_running_i[s];
        jobs[c][j].aborted   = job_aborted_i[s];
        jobs[c][j].cause     = cause_e'(job_cause_i[s*3+:3]);
        jobs[c][j].nsub      = job_nsub_i[s*SUB_W+:SUB_W];
        jobs[c][j].stat_base = job_stat_base_i[s*ADDR_W+:ADDR_W];
        jobs[c][j].bank0     = job_bank0_i[s*ADDR_W+:ADDR_W];
        jobs[c][j].bank1     = job_bank1_i[s*ADDR_W+:ADDR_W];
        jobs[c][j].deadline  = job_deadline_i[s*32+:32];
        jobs[c][j].tag       = job_tag_i[s*32+:32];
        jobs[c][j].win_base  = job_win_base_i[s*PAGE_W+:PAGE_W];
        jobs[c][j].win_limit = job_win_limit_i[s*PAGE_W+:PAGE_W];
      end
    end
  end

  always_comb begin
    w_beat            = '0;
    w_beat.sb.car     = w_car_i;
    w_beat.sb.jslot   = w_jslot_i;
    w_beat.sb.sub     = w_sub_i;
    w_beat.last       = w_last_i;
    w_beat.info       = '{result: result_e'(w_result_i), path: path_e'(w_path_i), terms: w_terms_i,
                          cause: cause_e'(w_cause_i), ratio: w_ratio_i, e_out: w_eout_i};
    w_beat.data       = w_data_i;
    rec               = '0;
    rec.sb.car        = rec_car_i;
    rec.sb.jslot      = rec_jslot_i;
    rec.sb.sub        = rec_sub_i;
    rec.info          = '{result: result_e'(rec_result_i), path: path_e'(rec_path_i),
                          terms: rec_terms_i, cause: cause_e'(rec_cause_i), ratio: rec_ratio_i,
                          e_out: rec_eout_i};
  end

  // UNIT
  bzf_wr u_wr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .jobs_i           (jobs),
    .time_i           (time_q),
    .win_commit_i     (win_commit_i),
    .w_valid_i        (w_valid_i),
    .w_ready_o        (w_ready_o),
    .w_i              (w_beat),
    .wr_space_o       (wr_space_o),
    .rec_valid_i      (rec_valid_i),
    .rec_ready_o      (rec_ready_o),
    .rec_i            (rec),
    .slot_strobe_i    (slot_strobe_i),
    .slot_num_i       (slot_num_i),
    .bank_sel_o       (bank_sel_o),
    .commit_pending_o (commit_pending_o),
    .idle_o           (idle_o),
    .quiet_o          (quiet_o),
    .res_valid_o      (res_valid_o),
    .res_o            (res),
    .job_end_valid_o  (job_end_valid_o),
    .job_end_o        (job_end),
    .err_o            (err),
    .m_axi_awvalid_o  (m_axi_awvalid),
    .m_axi_awready_i  (m_axi_awready),
    .m_axi_awid_o     (m_axi_awid),
    .m_axi_awaddr_o   (m_axi_awaddr),
    .m_axi_awlen_o    (m_axi_awlen),
    .m_axi_awsize_o   (m_axi_awsize),
    .m_axi_awburst_o  (m_axi_awburst),
    .m_axi_awlock_o   (m_axi_awlock),
    .m_axi_awcache_o  (m_axi_awcache),
    .m_axi_awprot_o   (m_axi_awprot),
    .m_axi_wvalid_o   (m_axi_wvalid),
    .m_axi_wready_i   (m_axi_wready),
    .m_axi_wdata_o    (m_axi_wdata),
    .m_axi_wstrb_o    (m_axi_wstrb),
    .m_axi_wlast_o    (m_axi_wlast),
    .m_axi_bvalid_i   (m_axi_bvalid),
    .m_axi_bready_o   (m_axi_bready),
    .m_axi_bid_i      (m_axi_bid),
    .m_axi_bresp_i    (m_axi_bresp)
  );

  // EVENTS TO FIELDS
  assign res_car_o    = res.car;
  assign res_jslot_o  = res.jslot;
  assign res_sub_o    = res.sub;
  assign res_result_o = res.result;
  assign res_cause_o  = res.cause;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      job_end_flipped_o[c]        = job_end[c].flipped;
      job_end_jslot_o[c]          = job_end[c].jslot;
      job_end_cause_o[c*3+:3]     = job_end[c].cause;
      job_end_slot_o[c*16+:16]    = job_end[c].slot_num;
      err_window_o[c]             = err[c].window;
      err_bus_o[c]                = err[c].bus;
    end
  end

endmodule
