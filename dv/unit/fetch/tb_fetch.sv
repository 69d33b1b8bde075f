// Test harness for bzf_fetch with the job and window tables as flat vectors.
module tb_fetch
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  localparam int unsigned JOBS = NUM_CAR * NUM_JSLOT
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  logic [NUM_CAR*PAGE_W-1:0]   cfg_win_base_i,
  input  logic [NUM_CAR*PAGE_W-1:0]   cfg_win_limit_i,
  input  logic [NUM_CAR-1:0]          win_commit_i,
  input  logic [JOBS-1:0]             job_aborted_i,
  input  logic [JOBS*3-1:0]           job_cause_i,
  input  logic [JOBS*ADDR_W-1:0]      job_h_base_i,
  input  logic [JOBS*ADDR_W-1:0]      job_exp_base_i,
  input  logic [JOBS*PAGE_W-1:0]      job_win_base_i,
  input  logic [JOBS*PAGE_W-1:0]      job_win_limit_i,

  input  logic                        fill_valid_i,
  output logic                        fill_ready_o,
  input  logic [CTX_W-1:0]            fill_ctx_i,
  input  logic [CAR_W-1:0]            fill_car_i,
  input  logic                        fill_jslot_i,
  input  logic [SUB_W-1:0]            fill_sub_i,
  output logic                        fill_done_valid_o,
  output logic [CTX_W-1:0]            fill_done_ctx_o,
  output logic [7:0]                  fill_done_exp_o,
  output logic [2:0]                  fill_done_cause_o,

  output logic [NUM_CAR-1:0]          idle_o,
  output logic [NUM_CAR-1:0]          quiet_o,
  output logic [NUM_CAR-1:0]          err_window_o,
  output logic [NUM_CAR-1:0]          err_bus_o,
  output logic [NUM_CAR-1:0]          err_other_o,
  output logic [JOBS-1:0]             rd_fail_window_o,
  output logic [JOBS-1:0]             rd_fail_bus_o,

  output logic                        hwr_valid_o,
  output logic [CAR_W-1:0]            hwr_car_o,
  output logic [CTX_W-1:0]            hwr_ctx_o,
  output logic [LAYER_W-1:0]          hwr_row_o,
  output logic [ROW_BITS-1:0]         hwr_data_o,

  output logic                        axi_arvalid,
  input  logic                        axi_arready,
  output logic [AXI_ID_W-1:0]         axi_arid,
  output logic [ADDR_W-1:0]           axi_araddr,
  output logic [7:0]                  axi_arlen,
  output logic [2:0]                  axi_arsize,
  output logic [1:0]                  axi_arburst,
  output logic                        axi_arlock,
  output logic [3:0]                  axi_arcache,
  output logic [2:0]                  axi_arprot,
  input  logic                        axi_rvalid,
  output logic                        axi_rready,
  input  logic [AXI_ID_W-1:0]         axi_rid,
  input  logic [AXI_DW-1:0]           axi_rdata,
  input  logic [1:0]                  axi_rresp,
  input  logic                        axi_rlast
);

  cfg_table_t   cfg;
  job_table_t   jobs;
  fill_req_t    fill;
  fill_done_t   fill_done;
  err_vec_t     err;
  rd_fail_vec_t rd_fail;
  hrow_wr_t     hwr;

  // TABLES
  always_comb begin
    cfg  = '0;
    jobs = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      cfg[car].enable    = 1'b1;
      cfg[car].win_base  = cfg_win_base_i[car*PAGE_W+:PAGE_W];
      cfg[car].win_limit = cfg_win_limit_i[car*PAGE_W+:PAGE_W];
      for (int slot = 0; slot < NUM_JSLOT; slot++) begin
        automatic int job = car * NUM_JSLOT + slot;
        jobs[car][slot].valid     = 1'b1;
        jobs[car][slot].running   = 1'b1;
        jobs[car][slot].aborted   = job_aborted_i[job];
        jobs[car][slot].cause     = cause_e'(job_cause_i[job*3+:3]);
        jobs[car][slot].h_base    = job_h_base_i[job*ADDR_W+:ADDR_W];
        jobs[car][slot].exp_base  = job_exp_base_i[job*ADDR_W+:ADDR_W];
        jobs[car][slot].win_base  = job_win_base_i[job*PAGE_W+:PAGE_W];
        jobs[car][slot].win_limit = job_win_limit_i[job*PAGE_W+:PAGE_W];
      end
    end
  end

  assign fill.ctx   = fill_ctx_i;
  assign fill.car   = fill_car_i;
  assign fill.jslot = fill_jslot_i;
  assign fill.sub   = fill_sub_i;

  bzf_fetch u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg),
    .jobs_i           (jobs),
    .win_commit_i     (win_commit_i),
    .fill_valid_i     (fill_valid_i),
    .fill_ready_o     (fill_ready_o),
    .fill_i           (fill),
    .fill_done_valid_o(fill_done_valid_o),
    .fill_done_o      (fill_done),
    .idle_o           (idle_o),
    .quiet_o          (quiet_o),
    .err_o            (err),
    .rd_fail_o        (rd_fail),
    .hwr_valid_o      (hwr_valid_o),
    .hwr_o            (hwr),
    .m_axi_arvalid_o  (axi_arvalid),
    .m_axi_arready_i  (axi_arready),
    .m_axi_arid_o     (axi_arid),
    .m_axi_araddr_o   (axi_araddr),
    .m_axi_arlen_o    (axi_arlen),
    .m_axi_arsize_o   (axi_arsize),
    .m_axi_arburst_o  (axi_arburst),
    .m_axi_arlock_o   (axi_arlock),
    .m_axi_arcache_o  (axi_arcache),
    .m_axi_arprot_o   (axi_arprot),
    .m_axi_rvalid_i   (axi_rvalid),
    .m_axi_rready_o   (axi_rready),
    .m_axi_rid_i      (axi_rid),
    .m_axi_rdata_i    (axi_rdata),
    .m_axi_rresp_i    (axi_rresp),
    .m_axi_rlast_i    (axi_rlast)
  );

  // FLAT OUTPUTS
  assign fill_done_ctx_o   = fill_done.ctx;
  assign fill_done_exp_o   = fill_done.h_exp;
  assign fill_done_cause_o = fill_done.cause;
  assign hwr_car_o         = hwr.addr.car;
  assign hwr_ctx_o         = hwr.addr.ctx;
  assign hwr_row_o         = hwr.addr.row;
  assign hwr_data_o        = hwr.data;

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_err
    assign err_window_o[car] = err[car].window;
    assign err_bus_o[car]    = err[car].bus;
    assign err_other_o[car]  = err[car].deadline || err[car].ring || err[car].rejected;
    for (genvar slot = 0; slot < NUM_JSLOT; slot++) begin : g_rd_fail
      assign rd_fail_window_o[car*NUM_JSLOT+slot] = rd_fail[car][slot].window;
      assign rd_fail_bus_o[car*NUM_JSLOT+slot]    = rd_fail[car][slot].bus;
    end
  end

endmodule
