// Unit harness of the scheduler with its structures split into plain fields.
module tb_sched
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic [31:0] time_i,

  // BUILD
  output logic [7:0] num_car_o,
  output logic [7:0] num_layer_o,
  output logic [7:0] num_ant_o,
  output logic [7:0] num_lane_o,

  // CARRIER CONFIGURATION
  input logic [       NUM_CAR-1:0] enable_i,
  input logic [NUM_CAR*PAGE_W-1:0] win_base_i,
  input logic [NUM_CAR*PAGE_W-1:0] win_limit_i,
  input logic [NUM_CAR*ADDR_W-1:0] bank0_i,
  input logic [NUM_CAR*ADDR_W-1:0] bank1_i,
  input logic [ NUM_CAR*SUB_W-1:0] nsub_i,
  input logic [     NUM_CAR*8-1:0] share_array_i,
  input logic [     NUM_CAR*8-1:0] share_exact_i,
  input logic [    NUM_CAR*16-1:0] sigma2_i,

  // RING HEADS
  input  logic [       NUM_CAR-1:0] ring_valid_i,
  input  logic [NUM_CAR*ADDR_W-1:0] ring_h_base_i,
  input  logic [NUM_CAR*ADDR_W-1:0] ring_exp_base_i,
  input  logic [NUM_CAR*ADDR_W-1:0] ring_stat_base_i,
  input  logic [    NUM_CAR*32-1:0] ring_deadline_i,
  input  logic [    NUM_CAR*32-1:0] ring_tag_i,
  output logic [       NUM_CAR-1:0] ring_pop_o,
  output logic [       NUM_CAR-1:0] ring_flush_o,

  // JOB SLOTS, index 2 * carrier + slot
  output logic [      NUM_CAR*2-1:0] job_valid_o,
  output logic [      NUM_CAR*2-1:0] job_running_o,
  output logic [      NUM_CAR*2-1:0] job_aborted_o,
  output logic [    NUM_CAR*2*3-1:0] job_cause_o,
  output logic [NUM_CAR*2*SUB_W-1:0] job_nsub_o,
  output logic [   NUM_CAR*2*32-1:0] job_tag_o,
  output logic [   NUM_CAR*2*16-1:0] job_sigma2_o,
  output logic                       job_take_valid_o,
  output logic [                7:0] job_take_car_o,
  output logic                       job_take_jslot_o,
  output logic [               31:0] job_take_tag_o,
  output logic [        NUM_CAR-1:0] status_enabled_o,
  output logic [        NUM_CAR-1:0] status_idle_o,
  output logic [        NUM_CAR-1:0] status_busy_o,
  output logic [        NUM_CAR-1:0] err_rejected_o,
  output logic [        NUM_CAR-1:0] err_deadline_o,
  output logic [        NUM_CAR-1:0] err_other_o,

  // FETCH
  output logic               fill_valid_o,
  input  logic               fill_ready_i,
  output logic [        7:0] fill_ctx_o,
  output logic [        7:0] fill_car_o,
  output logic               fill_jslot_o,
  output logic [        7:0] fill_sub_o,
  input  logic               fill_done_valid_i,
  input  logic [        7:0] fill_done_ctx_i,
  input  logic [        7:0] fill_done_exp_i,
  input  logic [        2:0] fill_done_cause_i,
  input  logic [NUM_CAR-1:0] fetch_idle_i,

  // STAGES
  output logic        g_valid_o,
  input  logic        g_ready_i,
  output logic [ 7:0] g_car_o,
  output logic        g_jslot_o,
  output logic [ 7:0] g_ctx_o,
  output logic [ 7:0] g_sub_o,
  output logic [ 7:0] g_age_o,
  output logic [ 7:0] g_exp_o,
  input  logic        arr_issue_fire_i,
  input  logic        dec_valid_i,
  input  logic [ 7:0] dec_ctx_i,
  input  logic        dec_path_i,
  input  logic [ 2:0] dec_terms_i,
  input  logic [15:0] dec_ratio_i,
  input  logic [ 6:0] dec_tshift_i,
  input  logic        s_done_valid_i,
  input  logic [ 7:0] s_done_ctx_i,
  output logic        c_valid_o,
  input  logic        c_ready_i,
  output logic [ 7:0] c_car_o,
  output logic        c_jslot_o,
  output logic [ 7:0] c_ctx_o,
  output logic [ 7:0] c_sub_o,
  input  logic        c_done_valid_i,
  input  logic [ 7:0] c_done_ctx_i,
  input  logic        c_singular_i,
  output logic        p_valid_o,
  input  logic        p_ready_i,
  output logic [ 7:0] p_car_o,
  output logic        p_jslot_o,
  output logic [ 7:0] p_ctx_o,
  output logic [ 7:0] p_sub_o,
  output logic [ 7:0] p_age_o,
  output logic        p_zero_o,
  output logic [ 1:0] p_result_o,
  output logic        p_path_o,
  output logic [ 2:0] p_terms_o,
  output logic [15:0] p_ratio_o,
  output logic [ 6:0] p_tshift_o,
  input  logic        p_done_valid_i,
  input  logic [ 7:0] p_done_ctx_i,

  // WRITER
  output logic               rec_valid_o,
  input  logic               rec_ready_i,
  output logic [        7:0] rec_car_o,
  output logic               rec_jslot_o,
  output logic [        7:0] rec_sub_o,
  output logic [        1:0] rec_result_o,
  output logic               rec_path_o,
  output logic [        2:0] rec_terms_o,
  output logic [        2:0] rec_cause_o,
  output logic [       15:0] rec_ratio_o,
  input  logic               job_end_valid_i,
  input  logic [        7:0] job_end_car_i,
  input  logic               job_end_jslot_i,
  input  logic               job_end_flipped_i,
  input  logic [        2:0] job_end_cause_i,
  input  logic [NUM_CAR-1:0] err_wr_bus_i,
  input  logic [NUM_CAR-1:0] wr_idle_i
);

  cfg_table_t                  cfg;
  desc_t         [NUM_CAR-1:0] ring_desc;
  job_table_t                  jobs;
  job_take_t                   job_take;
  sched_status_t [NUM_CAR-1:0] status;
  err_vec_t                    err_sched;
  err_vec_t                    err_wr;
  fill_req_t                   fill;
  fill_done_t                  fill_done;
  sb_t                         g_sb;
  exp_t                        g_exp;
  dom_dec_t                    dec;
  sb_t                         s_done;
  sb_t                         c_sb;
  sb_t                         c_done;
  p_start_t                    p_start;
  sb_t                         p_done;
  rec_req_t                    rec;
  job_end_t                    job_end;
  logic [NUM_CAR-1:0]          job_end_valid;
  job_end_t [NUM_CAR-1:0]      job_end_vec;

  function automatic sb_t token(logic [7:0] ctx);
    sb_t sb;
    sb     = '0;
    sb.ctx = ctx_t'(ctx);
    sb.car = ctx_car(ctx_t'(ctx));
    return sb;
  endfunction

  assign num_car_o   = 8'(NUM_CAR);
  assign num_layer_o = 8'(NUM_LAYER);
  assign num_ant_o   = 8'(NUM_ANT);
  assign num_lane_o  = 8'(NUM_LANE);

  // INPUT STRUCTURES
  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      cfg[c]                 = '0;
      cfg[c].enable          = enable_i[c];
      cfg[c].win_base        = win_base_i[c*PAGE_W+:PAGE_W];
      cfg[c].win_limit       = win_limit_i[c*PAGE_W+:PAGE_W];
      cfg[c].bank0           = bank0_i[c*ADDR_W+:ADDR_W];
      cfg[c].bank1           = bank1_i[c*ADDR_W+:ADDR_W];
      cfg[c].nsub            = nsub_i[c*SUB_W+:SUB_W];
      cfg[c].share_array     = share_array_i[c*8+:8];
      cfg[c].share_exact     = share_exact_i[c*8+:8];
      cfg[c].sigma2_mant     = sigma2_i[c*16+:16];
      ring_desc[c].h_base    = ring_h_base_i[c*ADDR_W+:ADDR_W];
      ring_desc[c].exp_base  = ring_exp_base_i[c*ADDR_W+:ADDR_W];
      ring_desc[c].stat_base = ring_stat_base_i[c*ADDR_W+:ADDR_W];
      ring_desc[c].deadline  = ring_deadline_i[c*32+:32];
      ring_desc[c].tag       = ring_tag_i[c*32+:32];
      err_wr[c]              = '0;
      err_wr[c].bus          = err_wr_bus_i[c];
    end
    fill_done.ctx   = ctx_t'(fill_done_ctx_i);
    fill_done.h_exp = exp_t'(fill_done_exp_i);
    fill_done.cause = cause_e'(fill_done_cause_i);
    dec             = '0;
    dec.sb          = token(dec_ctx_i);
    dec.path        = path_e'(dec_path_i);
    dec.terms       = dec_terms_i;
    dec.ratio       = dec_ratio_i;
    dec.tshift      = {NUM_LAYER{tshift_t'(dec_tshift_i)}};
    s_done          = token(s_done_ctx_i);
    c_done          = token(c_done_ctx_i);
    p_done          = token(p_done_ctx_i);
    job_end         = '0;
    job_end.car     = car_t'(job_end_car_i);
    job_end.jslot   = job_end_jslot_i;
    job_end.flipped = job_end_flipped_i;
    job_end.cause   = cause_e'(job_end_cause_i);
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      job_end_valid[c] = job_end_valid_i && (job_end.car == car_t'(c));
      job_end_vec[c]   = job_end;
    end
  end

  // OUTPUT FIELDS
  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
        job_valid_o[2*c+s]               = jobs[c][s].valid;
        job_running_o[2*c+s]             = jobs[c][s].running;
        job_aborted_o[2*c+s]             = jobs[c][s].aborted;
        job_cause_o[(2*c+s)*3+:3]        = jobs[c][s].cause;
        job_nsub_o[(2*c+s)*SUB_W+:SUB_W] = jobs[c][s].nsub;
        job_tag_o[(2*c+s)*32+:32]        = jobs[c][s].tag;
        job_sigma2_o[(2*c+s)*16+:16]     = jobs[c][s].sigma2_mant;
      end
      status_enabled_o[c] = status[c].enabled;
      status_idle_o[c]    = status[c].idle;
      status_busy_o[c]    = status[c].busy;
      err_rejected_o[c]   = err_sched[c].rejected;
      err_deadline_o[c]   = err_sched[c].deadline;
      err_other_o[c]      = err_sched[c].window || err_sched[c].bus || err_sched[c].ring;
    end
  end

  assign job_take_car_o   = 8'(job_take.car);
  assign job_take_jslot_o = job_take.jslot;
  assign job_take_tag_o   = job_take.tag;
  assign fill_ctx_o       = 8'(fill.ctx);
  assign fill_car_o       = 8'(fill.car);
  assign fill_jslot_o     = fill.jslot;
  assign fill_sub_o       = 8'(fill.sub);
  assign g_car_o          = 8'(g_sb.car);
  assign g_jslot_o        = g_sb.jslot;
  assign g_ctx_o          = 8'(g_sb.ctx);
  assign g_sub_o          = 8'(g_sb.sub);
  assign g_age_o          = g_sb.age;
  assign g_exp_o          = g_exp;
  assign c_car_o          = 8'(c_sb.car);
  assign c_jslot_o        = c_sb.jslot;
  assign c_ctx_o          = 8'(c_sb.ctx);
  assign c_sub_o          = 8'(c_sb.sub);
  assign p_car_o          = 8'(p_start.sb.car);
  assign p_jslot_o        = p_start.sb.jslot;
  assign p_ctx_o          = 8'(p_start.sb.ctx);
  assign p_sub_o          = 8'(p_start.sb.sub);
  assign p_age_o          = p_start.sb.age;
  assign p_zero_o         = p_start.zero;
  assign p_result_o       = p_start.info.result;
  assign p_path_o         = p_start.info.path;
  assign p_terms_o        = p_start.info.terms;
  assign p_ratio_o        = p_start.info.ratio;
  assign p_tshift_o       = p_start.tshift[0];
  assign rec_car_o        = 8'(rec.sb.car);
  assign rec_jslot_o      = rec.sb.jslot;
  assign rec_sub_o        = 8'(rec.sb.sub);
  assign rec_result_o     = rec.info.result;
  assign rec_path_o       = rec.info.path;
  assign rec_terms_o      = rec.info.terms;
  assign rec_cause_o      = rec.info.cause;
  assign rec_ratio_o      = rec.info.ratio;

  bzf_sched u_sched (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .time_i           (time_i),
    .ring_valid_i     (ring_valid_i),
    .ring_desc_i      (ring_desc),
    .ring_pop_o       (ring_pop_o),
    .ring_flush_o     (ring_flush_o),
    .jobs_o           (jobs),
    .job_take_valid_o (job_take_valid_o),
    .job_take_o       (job_take),
    .status_o         (status),
    .err_o            (err_sched),
    .fill_valid_o     (fill_valid_o),
    .fill_ready_i     (fill_ready_i),
    .fill_o           (fill),
    .fill_done_valid_i(fill_done_valid_i),
    .fill_done_i      (fill_done),
    .fetch_idle_i     (fetch_idle_i),
    .rd_fail_i        ('0),
    .g_valid_o        (g_valid_o),
    .g_ready_i        (g_ready_i),
    .g_sb_o           (g_sb),
    .g_exp_o          (g_exp),
    .arr_issue_fire_i (arr_issue_fire_i),
    .dec_valid_i      (dec_valid_i),
    .dec_i            (dec),
    .s_done_valid_i   (s_done_valid_i),
    .s_done_i         (s_done),
    .c_valid_o        (c_valid_o),
    .c_ready_i        (c_ready_i),
    .c_sb_o           (c_sb),
    .c_done_valid_i   (c_done_valid_i),
    .c_done_i         (c_done),
    .c_singular_i     (c_singular_i),
    .p_valid_o        (p_valid_o),
    .p_ready_i        (p_ready_i),
    .p_o              (p_start),
    .p_done_valid_i   (p_done_valid_i),
    .p_done_i         (p_done),
    .rec_valid_o      (rec_valid_o),
    .rec_ready_i      (rec_ready_i),
    .rec_o            (rec),
    .job_end_valid_i  (job_end_valid),
    .job_end_i        (job_end_vec),
    .err_wr_i         (err_wr),
    .wr_idle_i        (wr_idle_i)
  );

endmodule
