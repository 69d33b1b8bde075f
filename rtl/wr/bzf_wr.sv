// AXI4 write side for weights, exponents and status records, with the bank commit.
module bzf_wr
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input cfg_table_t               cfg_i,
  input job_table_t               jobs_i,
  input logic       [       31:0] time_i,
  input logic       [NUM_CAR-1:0] win_commit_i,

  input  logic     w_valid_i,
  output logic     w_ready_o,
  input  w_beat_t  w_i,
  output logic     wr_space_o,
  input  logic     rec_valid_i,
  output logic     rec_ready_o,
  input  rec_req_t rec_i,

  input  logic                   slot_strobe_i,
  input  logic     [       15:0] slot_num_i,
  output logic     [NUM_CAR-1:0] bank_sel_o,
  output logic     [NUM_CAR-1:0] commit_pending_o,
  output logic     [NUM_CAR-1:0] idle_o,
  output logic     [NUM_CAR-1:0] quiet_o,
  output logic                   res_valid_o,
  output res_evt_t               res_o,
  output logic     [NUM_CAR-1:0] job_end_valid_o,
  output job_end_t [NUM_CAR-1:0] job_end_o,
  output err_vec_t               err_o,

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
  input  logic [         1:0] m_axi_bresp_i
);

  `include "bzf_assert.svh"

  localparam int unsigned W_BURSTS = SUB_BEATS / BURST_MAX;
  localparam int unsigned BURST_IDX_W = $clog2(W_BURSTS);
  localparam int unsigned REC_BITS = REC_BYTES * 8;
  localparam int unsigned OUT_DEPTH = 16;  // writes awaiting their response
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 4;  // accepted bursts awaiting their data
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam logic [3:0] AXCACHE = 4'b0011;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // WEIGHT BUFFER
  logic      [                  1:0] buf_full;
  sb_t       [                  1:0] buf_sb;
  rec_info_t [                  1:0] buf_info;
  logic                              buf_fill_busy;
  car_t                              buf_fill_car;
  logic                              buf_rd_valid;
  logic                              buf_rd_bank;
  logic      [$clog2(SUB_BEATS)-1:0] buf_rd_addr;
  logic      [           AXI_DW-1:0] buf_rd_data;
  logic      [                  1:0] buf_release;

  bzf_wr_buf u_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (run_q),
    .w_valid_i  (w_valid_i),
    .w_ready_o  (w_ready_o),
    .w_i        (w_i),
    .space_o    (wr_space_o),
    .full_o     (buf_full),
    .sb_o       (buf_sb),
    .info_o     (buf_info),
    .fill_busy_o(buf_fill_busy),
    .fill_car_o (buf_fill_car),
    .rd_valid_i (buf_rd_valid),
    .rd_bank_i  (buf_rd_bank),
    .rd_addr_i  (buf_rd_addr),
    .rd_data_o  (buf_rd_data),
    .release_i  (buf_release)
  );

  // ISSUE
  logic                      read_done;
  logic    [            1:0] read_done_bank;
  logic                      desc_ram;
  logic                      desc_bank;
  logic    [BURST_IDX_W-1:0] desc_burst;
  logic                      desc_rec;
  logic    [ BEAT_OFS_W-1:0] desc_lane;
  logic    [   REC_BITS-1:0] desc_payload;
  logic    [   WQ_CNT_W-1:0] wq_count;
  logic                      out_room;
  logic                      issue;
  logic                      finish;
  logic                      win_fail;
  logic                      cur_valid;
  // The context and age of a token are not needed past the product stage.
  /* verilator lint_off UNUSEDSIGNAL */
  sb_t                       cur_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  result_e                   res_result;
  cause_e                    res_cause;
  logic                      aw_fire;

  bzf_wr_issue #(
      .WQ_DEPTH(WQ_DEPTH)
  ) u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .run_i         (run_q),
    .cfg_i         (cfg_i),
    .jobs_i        (jobs_i),
    .win_commit_i  (win_commit_i),
    .bank_sel_i    (bank_sel_o),
    .buf_full_i    (buf_full),
    .buf_sb_i      (buf_sb),
    .buf_info_i    (buf_info),
    .read_done_i   (read_done_bank),
    .buf_release_o (buf_release),
    .rec_valid_i   (rec_valid_i),
    .rec_ready_o   (rec_ready_o),
    .rec_i         (rec_i),
    .aw_valid_o    (m_axi_awvalid_o),
    .aw_ready_i    (m_axi_awready_i),
    .aw_addr_o     (m_axi_awaddr_o),
    .aw_len_o      (m_axi_awlen_o),
    .desc_ram_o    (desc_ram),
    .desc_bank_o   (desc_bank),
    .desc_burst_o  (desc_burst),
    .desc_rec_o    (desc_rec),
    .desc_lane_o   (desc_lane),
    .desc_payload_o(desc_payload),
    .wq_count_i    (wq_count),
    .out_room_i    (out_room),
    .issue_o       (issue),
    .finish_o      (finish),
    .win_fail_o    (win_fail),
    .cur_valid_o   (cur_valid),
    .cur_sb_o      (cur_sb),
    .res_result_o  (res_result),
    .res_cause_o   (res_cause)
  );

  assign aw_fire         = m_axi_awvalid_o && m_axi_awready_i;
  assign m_axi_awid_o    = '0;
  assign m_axi_awsize_o  = 3'(BEAT_OFS_W);
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = AXCACHE;
  assign m_axi_awprot_o  = 3'b000;

  // W CHANNEL
  bzf_wr_wchan #(
      .WQ_DEPTH(WQ_DEPTH)
  ) u_wchan (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .aw_fire_i     (aw_fire),
    .desc_ram_i    (desc_ram),
    .desc_bank_i   (desc_bank),
    .desc_burst_i  (desc_burst),
    .desc_rec_i    (desc_rec),
    .desc_lane_i   (desc_lane),
    .desc_payload_i(desc_payload),
    .wq_count_o    (wq_count),
    .rd_valid_o    (buf_rd_valid),
    .rd_bank_o     (buf_rd_bank),
    .rd_addr_o     (buf_rd_addr),
    .rd_data_i     (buf_rd_data),
    .read_done_o   (read_done_bank),
    .m_axi_wvalid_o(m_axi_wvalid_o),
    .m_axi_wready_i(m_axi_wready_i),
    .m_axi_wdata_o (m_axi_wdata_o),
    .m_axi_wstrb_o (m_axi_wstrb_o),
    .m_axi_wlast_o (m_axi_wlast_o)
  );

  assign read_done = |read_done_bank;

  // B CHANNEL
  logic                            b_done;
  logic                            b_err;
  car_t                            b_car;
  jslot_t                          b_jslot;
  logic   [NUM_CAR-1:0][OUT_W-1:0] car_out;

  bzf_wr_track #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_track (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .run_i         (run_q),
    .win_commit_i  (win_commit_i),
    .issue_i       (issue),
    .issue_car_i   (cur_sb.car),
    .issue_jslot_i (cur_sb.jslot),
    .out_room_o    (out_room),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .m_axi_bid_i   (m_axi_bid_i),
    .m_axi_bresp_i (m_axi_bresp_i),
    .b_done_o      (b_done),
    .b_err_o       (b_err),
    .b_car_o       (b_car),
    .b_jslot_o     (b_jslot),
    .car_out_o     (car_out),
    .quiet_o       (quiet_o)
  );

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      logic held;
      held = (buf_full[0] && (buf_sb[0].car == car_t'(c))) ||
             (buf_full[1] && (buf_sb[1].car == car_t'(c))) ||
             (buf_fill_busy && (buf_fill_car == car_t'(c))) ||
             (cur_valid && (cur_sb.car == car_t'(c)));
      idle_o[c] = !held && (car_out[c] == '0);
    end
  end

  // EVENTS
  logic     res_valid_q;
  res_evt_t res_q;
  err_vec_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_q       <= '0;
      err_q       <= '0;
    end else begin
      res_valid_q <= finish;
      if (finish) begin
        res_q <= '{
            car: cur_sb.car,
            jslot: cur_sb.jslot,
            sub: cur_sb.sub,
            result: res_result,
            cause: res_cause
        };
      end
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        err_q[c]        <= '0;
        err_q[c].window <= win_fail && (cur_sb.car == car_t'(c));
        err_q[c].bus    <= b_done && b_err && (b_car == car_t'(c));
      end
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o       = res_q;
  assign err_o       = err_q;

  // COMMIT
  // The commit reads a local copy of TIME, counted from the same reset, to keep the port's
  // input delay off the flip path. TIME is a free-running count, so the two always agree.
  // The upper half takes a carry registered a cycle ahead to keep the increments short.
  localparam int unsigned HALF_W = 16;

  logic [HALF_W-1:0] time_low_q;
  logic [HALF_W-1:0] time_high_q;
  logic              time_carry_q;  // low half is all ones
  logic [      31:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_low_q   <= '0;
      time_high_q  <= '0;
      time_carry_q <= 1'b0;
    end else begin
      time_low_q   <= time_low_q + HALF_W'(1);
      time_carry_q <= (time_low_q == {{(HALF_W - 1) {1'b1}}, 1'b0});
      if (time_carry_q) begin
        time_high_q <= time_high_q + HALF_W'(1);
      end
    end
  end

  assign time_q = {time_high_q, time_low_q};

  bzf_wr_commit #(
      .OUT_W(OUT_W)
  ) u_commit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .jobs_i          (jobs_i),
    .time_i          (time_q),
    .slot_strobe_i   (slot_strobe_i),
    .slot_num_i      (slot_num_i),
    .rec_done_i      (finish),
    .rec_car_i       (cur_sb.car),
    .rec_jslot_i     (cur_sb.jslot),
    .aw_load_i       (issue),
    .aw_car_i        (cur_sb.car),
    .aw_jslot_i      (cur_sb.jslot),
    .b_done_i        (b_done),
    .b_car_i         (b_car),
    .b_jslot_i       (b_jslot),
    .b_err_i         (b_err),
    .bank_sel_o      (bank_sel_o),
    .commit_pending_o(commit_pending_o),
    .job_end_valid_o (job_end_valid_o),
    .job_end_o       (job_end_o)
  );

  // CHECKS
  `BZF_ASSERT(a_time_tracks_port, time_q == time_i)
  `BZF_ASSERT(
      a_no_4k_cross,
      m_axi_awvalid_o |-> ((32'(m_axi_awaddr_o[11:0]) + (32'(m_axi_awlen_o) + 32'd1) * BEAT_BYTES) <= 32'd4096))
  `BZF_ASSERT_KNOWN(a_res_valid_known, res_valid_o)
  `BZF_ASSERT_KNOWN(a_job_end_known, job_end_valid_o)
  `BZF_COVER(c_buffer_read, read_done)

  // Burst lengths are replayed in simulation so that every wlast can be checked against
  // the AWLEN it belongs to.
`ifndef SYNTHESIS
  logic [7:0] len_hist_q[OUT_DEPTH];
  logic [$clog2(OUT_DEPTH)-1:0] len_wr_q;
  logic [$clog2(OUT_DEPTH)-1:0] len_rd_q;
  logic [OUT_W-1:0] len_count_q;
  logic [7:0] w_beat_q;
  logic w_fire;

  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_wr_q    <= '0;
      len_rd_q    <= '0;
      len_count_q <= '0;
      w_beat_q    <= '0;
    end else begin
      if (aw_fire) begin
        len_hist_q[len_wr_q] <= m_axi_awlen_o;
        len_wr_q             <= len_wr_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= m_axi_wlast_o ? 8'd0 : w_beat_q + 8'd1;
        if (m_axi_wlast_o) begin
          len_rd_q <= len_rd_q + 1'b1;
        end
      end
      len_count_q <= len_count_q + OUT_W'(aw_fire) - OUT_W'(w_fire && m_axi_wlast_o);
    end
  end

  `BZF_ASSERT(a_w_after_aw, m_axi_wvalid_o |-> (len_count_q != '0))
  `BZF_ASSERT(a_wlast_matches_awlen,
              w_fire |-> (m_axi_wlast_o == (w_beat_q == len_hist_q[len_rd_q])))
`endif

endmodule
