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
  localparam int unsigned BURST_BYTES = BURST_MAX * BEAT_BYTES;
  localparam int unsigned BEAT_IDX_W = $clog2(BURST_MAX);
  localparam int unsigned STEP_W = $clog2(W_BURSTS + 2);
  localparam logic [STEP_W-1:0] STEP_EXP = STEP_W'(W_BURSTS);
  localparam logic [STEP_W-1:0] STEP_REC = STEP_W'(W_BURSTS + 1);
  localparam int unsigned REC_BITS = REC_BYTES * 8;
  localparam int unsigned OUT_DEPTH = 16;  // writes awaiting their response
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 4;  // accepted bursts awaiting their data
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned WOUT_DEPTH = 4;
  localparam int unsigned WOUT_CNT_W = $clog2(WOUT_DEPTH + 1);
  localparam int unsigned WOUT_BITS = AXI_DW + BEAT_BYTES + 1;
  localparam logic [3:0] AXCACHE = 4'b0011;

  typedef struct packed {
    logic                   ram;      // burst from the weight buffer
    logic                   bank;
    logic [BURST_IDX_W-1:0] burst;
    logic                   rec;      // single beat: record, else exponent
    logic [BEAT_OFS_W-1:0]  lane;
    logic [REC_BITS-1:0]    payload;
  } wdesc_t;

  typedef struct packed {
    car_t   car;
    jslot_t jslot;
  } job_id_t;

  function automatic logic [REC_BITS-1:0] record_bits(rec_info_t info, sub_t sub, logic [15:0] tag);
    logic [REC_BITS-1:0] rec;
    rec        = '0;
    rec[1:0]   = info.result;
    rec[2]     = info.path;
    rec[5:3]   = info.terms;
    rec[10:8]  = info.cause;
    rec[31:16] = info.ratio;
    rec[39:32] = info.e_out;
    rec[46:40] = sub;
    rec[63:48] = tag;
    return rec;
  endfunction

  // Bank range of a job, used by the check on the held bank.
  function automatic logic in_bank(addr_t addr, addr_t base, sub_t nsub);
    logic [ADDR_W:0] top;
    top = {1'b0, base} + (ADDR_W + 1)'(BANK_W_OFFSET) + (ADDR_W + 1)'(nsub) * SUB_BYTES;
    return ({1'b0, addr} >= {1'b0, base}) && ({1'b0, addr} < top);
  endfunction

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

  // ITEM SELECTION
  // Weight subbands and scheduler records alternate when both wait.
  logic                                  cur_valid_q;
  logic                                  cur_weights_q;
  logic                                  cur_bank_q;
  // The context and age of a token are not needed past the product stage.
  /* verilator lint_off UNUSEDSIGNAL */
  sb_t                                   cur_sb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rec_info_t                             cur_info_q;
  logic      [STEP_W-1:0]                cur_step_q;
  logic                                  cur_drop_q;
  logic                                  next_bank_q;
  logic                                  prefer_rec_q;
  logic                                  take_w;
  logic                                  take_rec;
  logic                                  w_pending;
  logic      [       1:0]                bank_taken_q;
  logic      [       1:0]                bank_done_q;
  logic      [       1:0][BURST_IDX_W:0] bank_pend_q;

  // A bank stays full until its release, so it is marked taken from selection onwards.
  assign w_pending   = buf_full[next_bank_q] && !bank_taken_q[next_bank_q];
  assign take_w      = run_q && !cur_valid_q && w_pending && (!rec_valid_i || !prefer_rec_q);
  assign take_rec    = run_q && !cur_valid_q && rec_valid_i && (!w_pending || prefer_rec_q);
  assign rec_ready_o = take_rec;

  // STEP DECODE
  job_t                 cur_job;
  car_cfg_t             cur_cfg;
  addr_t                write_bank;
  addr_t                sub_base;
  addr_t                step_addr;
  logic      [ADDR_W:0] step_bytes;
  logic                 step_is_w;
  logic                 step_is_rec;
  logic                 range_ok;
  logic                 job_aborted;
  rec_info_t            rec_info;

  assign cur_job     = jobs_i[cur_sb_q.car][cur_sb_q.jslot];
  assign cur_cfg     = cfg_i[cur_sb_q.car];
  assign write_bank  = bank_sel_o[cur_sb_q.car] ? cur_job.bank0 : cur_job.bank1;
  assign sub_base    = write_bank + addr_t'(BANK_W_OFFSET) + (addr_t'(cur_sb_q.sub) * SUB_BYTES);
  assign step_is_w   = (cur_step_q < STEP_EXP);
  assign step_is_rec = (cur_step_q == STEP_REC);
  assign job_aborted = cur_job.aborted;

  always_comb begin
    if (step_is_w) begin
      step_addr  = sub_base + (addr_t'(cur_step_q) * BURST_BYTES);
      step_bytes = (ADDR_W + 1)'(BURST_BYTES);
    end else if (step_is_rec) begin
      step_addr  = cur_job.stat_base + (addr_t'(cur_sb_q.sub) * REC_BYTES);
      step_bytes = (ADDR_W + 1)'(REC_BYTES);
    end else begin
      step_addr  = write_bank + addr_t'(cur_sb_q.sub);
      step_bytes = (ADDR_W + 1)'(1);
    end
  end

  // The step address and then its window check are registered, so a step issues at the
  // earliest two cycles after the item or its step changed. A commit of the carrier's window
  // discards the held check, so that no write checked against the old window issues after
  // the commit cycle, where quiet_o would not count it.
  addr_t step_addr_q;
  logic  step_ready_q;  // step_addr_q belongs to the current step
  logic  range_ok_q;
  logic  check_ready_q;  // range_ok_q belongs to the current step and window
  logic  step_change;
  logic  range_ok_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_addr_q   <= '0;
      step_ready_q  <= 1'b0;
      range_ok_q    <= 1'b0;
      check_ready_q <= 1'b0;
    end else begin
      step_addr_q   <= step_addr;
      step_ready_q  <= cur_valid_q && !step_change;
      range_ok_q    <= range_ok_now;
      check_ready_q <= step_ready_q && !step_change && !win_commit_i[cur_sb_q.car];
    end
  end

  assign range_ok_now = job_range_ok(step_addr_q, step_bytes, cur_job, cur_cfg);
  assign range_ok     = range_ok_q;

  // A weight subband whose job was aborted before its record went out reports stale.
  always_comb begin
    rec_info = cur_info_q;
    if (cur_weights_q && (cur_drop_q || job_aborted)) begin
      rec_info.result = RES_STALE;
      rec_info.cause  = cur_job.cause;
    end
  end

  // STEP ACTIONS
  logic    aw_valid_q;
  addr_t   aw_addr_q;
  logic [7:0] aw_len_q;
  job_id_t aw_job_q;
  logic    aw_bank_write_q;
  wdesc_t  aw_desc_q;
  logic    aw_fire;
  logic    aw_free;
  logic    out_room;
  logic [WQ_CNT_W-1:0] wq_count;
  logic    can_step;
  logic    issue;
  logic    skip_to_rec;
  logic    finish;
  logic    win_fail;
  wdesc_t  step_desc;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign aw_free = !aw_valid_q || m_axi_awready_i;
  assign step_change = take_w || take_rec || finish || skip_to_rec || issue || win_fail;
  assign can_step    = cur_valid_q && check_ready_q && aw_free && out_room &&
                    ((32'(wq_count) + 32'(aw_valid_q)) < WQ_DEPTH);

  always_comb begin
    issue       = 1'b0;
    skip_to_rec = 1'b0;
    finish      = 1'b0;
    win_fail    = 1'b0;
    if (can_step) begin
      if (step_is_rec) begin
        finish   = 1'b1;
        issue    = range_ok;
        win_fail = !range_ok;
      end else if (cur_drop_q || job_aborted) begin
        skip_to_rec = 1'b1;
      end else begin
        issue    = range_ok;
        win_fail = !range_ok;
      end
    end
  end

  always_comb begin
    step_desc = '0;
    step_desc.ram = step_is_w;
    step_desc.bank = cur_bank_q;
    step_desc.burst = BURST_IDX_W'(cur_step_q);
    step_desc.rec = step_is_rec;
    step_desc.lane = step_addr_q[BEAT_OFS_W-1:0];
    step_desc.payload = step_is_rec ? record_bits(rec_info, cur_sb_q.sub, cur_job.tag[15:0]) :
        REC_BITS'(cur_info_q.e_out);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_weights_q <= 1'b0;
      cur_bank_q    <= 1'b0;
      cur_sb_q      <= '0;
      cur_info_q    <= '0;
      cur_step_q    <= '0;
      cur_drop_q    <= 1'b0;
      next_bank_q   <= 1'b0;
      prefer_rec_q  <= 1'b0;
    end else begin
      if (take_w) begin
        cur_valid_q   <= 1'b1;
        cur_weights_q <= 1'b1;
        cur_bank_q    <= next_bank_q;
        cur_sb_q      <= buf_sb[next_bank_q];
        cur_info_q    <= buf_info[next_bank_q];
        cur_step_q    <= '0;
        cur_drop_q    <= 1'b0;
        next_bank_q   <= !next_bank_q;
        prefer_rec_q  <= 1'b1;
      end else if (take_rec) begin
        cur_valid_q   <= 1'b1;
        cur_weights_q <= 1'b0;
        cur_sb_q      <= rec_i.sb;
        cur_info_q    <= rec_i.info;
        cur_step_q    <= STEP_REC;
        cur_drop_q    <= 1'b0;
        prefer_rec_q  <= 1'b0;
      end else if (finish) begin
        cur_valid_q <= 1'b0;
      end else if (skip_to_rec) begin
        cur_drop_q <= 1'b1;
        cur_step_q <= STEP_REC;
      end else if (issue || win_fail) begin
        cur_step_q <= cur_step_q + STEP_W'(1);
      end
    end
  end

  // AW CHANNEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q      <= 1'b0;
      aw_addr_q       <= '0;
      aw_len_q        <= '0;
      aw_job_q        <= '0;
      aw_bank_write_q <= 1'b0;
      aw_desc_q       <= '0;
    end else if (issue) begin
      aw_valid_q      <= 1'b1;
      aw_addr_q       <= {step_addr_q[ADDR_W-1:BEAT_OFS_W], BEAT_OFS_W'(0)};
      aw_len_q        <= step_is_w ? 8'(BURST_MAX - 1) : 8'd0;
      aw_job_q        <= '{car: cur_sb_q.car, jslot: cur_sb_q.jslot};
      aw_bank_write_q <= !step_is_rec;
      aw_desc_q       <= step_desc;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = aw_len_q;
  assign m_axi_awsize_o  = 3'(BEAT_OFS_W);
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = AXCACHE;
  assign m_axi_awprot_o  = 3'b000;

  // BUFFER RELEASE
  // A bank is handed back once the issuer has left its subband and every burst taken
  // from it has read its last beat.
  logic   [1:0] pend_add;
  logic   [1:0] pend_sub;
  logic         launch;
  logic         launch_last;
  wdesc_t       wq_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_taken_q <= '0;
      bank_done_q  <= '0;
      bank_pend_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        bank_pend_q[b] <= bank_pend_q[b] + (BURST_IDX_W + 1)'(pend_add[b]) -
                          (BURST_IDX_W + 1)'(pend_sub[b]);
        if (buf_release[b]) begin
          bank_taken_q[b] <= 1'b0;
        end else if (take_w && (next_bank_q == 1'(b))) begin
          bank_taken_q[b] <= 1'b1;
        end
        if (buf_release[b]) begin
          bank_done_q[b] <= 1'b0;
        end else if (finish && cur_weights_q && (cur_bank_q == 1'(b))) begin
          bank_done_q[b] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      pend_add[b]    = issue && step_is_w && (cur_bank_q == 1'(b));
      pend_sub[b]    = launch && launch_last && wq_desc.ram && (wq_desc.bank == 1'(b));
      buf_release[b] = bank_done_q[b] && (bank_pend_q[b] == '0);
    end
  end

  // W CHANNEL
  logic                  wq_valid;
  logic                  wq_pop;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic                  pipe_valid_q;
  logic                  pipe_ram_q;
  logic                  pipe_last_q;
  logic [    AXI_DW-1:0] pipe_data_q;
  logic [BEAT_BYTES-1:0] pipe_strb_q;
  logic [WOUT_CNT_W-1:0] wout_count;
  logic [ WOUT_BITS-1:0] wout_in;
  logic [ WOUT_BITS-1:0] wout_out;
  logic                  wout_ready;
  logic                  wq_room_ok;

  bzf_fifo #(
      .WIDTH($bits(wdesc_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_fire),
    .in_ready_o (wq_room_ok),
    .in_data_i  (aw_desc_q),
    .out_valid_o(wq_valid),
    .out_ready_i(wq_pop),
    .out_data_o (wq_desc),
    .count_o    (wq_count)
  );

  assign launch       = wq_valid && ((32'(wout_count) + 32'(pipe_valid_q)) < WOUT_DEPTH);
  assign launch_last  = !wq_desc.ram || (beat_q == BEAT_IDX_W'(BURST_MAX - 1));
  assign wq_pop       = launch && launch_last;

  assign buf_rd_valid = launch && wq_desc.ram;
  assign buf_rd_bank  = wq_desc.bank;
  assign buf_rd_addr  = {wq_desc.burst, beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      pipe_valid_q <= 1'b0;
      pipe_ram_q   <= 1'b0;
      pipe_last_q  <= 1'b0;
      pipe_data_q  <= '0;
      pipe_strb_q  <= '0;
    end else begin
      pipe_valid_q <= launch;
      if (launch) begin
        pipe_ram_q  <= wq_desc.ram;
        pipe_last_q <= launch_last;
        if (wq_desc.ram) begin
          beat_q <= beat_q + BEAT_IDX_W'(1);
        end
        if (wq_desc.rec) begin
          pipe_data_q <= {(BEAT_BYTES / REC_BYTES) {wq_desc.payload}};
          pipe_strb_q <= BEAT_BYTES'({REC_BYTES{1'b1}}) << wq_desc.lane;
        end else begin
          pipe_data_q <= {BEAT_BYTES{wq_desc.payload[7:0]}};
          pipe_strb_q <= BEAT_BYTES'(1) << wq_desc.lane;
        end
      end
    end
  end

  assign wout_in = {
    pipe_ram_q ? buf_rd_data : pipe_data_q,
    pipe_ram_q ? {BEAT_BYTES{1'b1}} : pipe_strb_q,
    pipe_last_q
  };

  bzf_fifo #(
      .WIDTH(WOUT_BITS),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pipe_valid_q),
    .in_ready_o (wout_ready),
    .in_data_i  (wout_in),
    .out_valid_o(m_axi_wvalid_o),
    .out_ready_i(m_axi_wready_i),
    .out_data_o (wout_out),
    .count_o    (wout_count)
  );

  assign {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o} = wout_out;

  // B CHANNEL
  logic    b_fire;
  logic    b_err;
  logic    track_valid;
  job_id_t track_job;
  job_id_t issue_job;
  logic [OUT_W-1:0] track_count;

  assign m_axi_bready_o = run_q;
  assign b_fire         = m_axi_bvalid_i && m_axi_bready_o;
  assign b_err          = (m_axi_bresp_i != 2'b00);
  assign issue_job      = '{car: cur_sb_q.car, jslot: cur_sb_q.jslot};

  bzf_fifo #(
      .WIDTH($bits(job_id_t)),
      .DEPTH(OUT_DEPTH)
  ) u_track (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (issue),
    .in_ready_o (out_room),
    .in_data_i  (issue_job),
    .out_valid_o(track_valid),
    .out_ready_i(b_fire),
    .out_data_o (track_job),
    .count_o    (track_count)
  );

  // CARRIER COUNTS
  logic [NUM_CAR-1:0][OUT_W-1:0] car_out_q;
  logic [NUM_CAR-1:0][OUT_W-1:0] car_out_d;
  logic [NUM_CAR-1:0][OUT_W-1:0] quiet_cnt_q;
  logic [       31:0]            car_out_sum;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      car_out_d[c] = car_out_q[c] + OUT_W'(issue && (cur_sb_q.car == car_t'(c))) -
                     OUT_W'(b_fire && (track_job.car == car_t'(c)));
    end
  end

  // Bursts presented before a window commit count as issued under the old window, so
  // quiet waits for the responses of everything counted at that commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      car_out_q   <= '0;
      quiet_cnt_q <= '0;
    end else begin
      car_out_q <= car_out_d;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        if (win_commit_i[c]) begin
          quiet_cnt_q[c] <= car_out_d[c];
        end else if (b_fire && (track_job.car == car_t'(c)) && (quiet_cnt_q[c] != '0)) begin
          quiet_cnt_q[c] <= quiet_cnt_q[c] - OUT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      logic held;
      held = (buf_full[0] && (buf_sb[0].car == car_t'(c))) ||
             (buf_full[1] && (buf_sb[1].car == car_t'(c))) ||
             (buf_fill_busy && (buf_fill_car == car_t'(c))) ||
             (cur_valid_q && (cur_sb_q.car == car_t'(c)));
      idle_o[c] = !held && (car_out_q[c] == '0);
      quiet_o[c] = (quiet_cnt_q[c] == '0);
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
            car: cur_sb_q.car,
            jslot: cur_sb_q.jslot,
            sub: cur_sb_q.sub,
            result: rec_info.result,
            cause: rec_info.cause
        };
      end
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        err_q[c]        <= '0;
        err_q[c].window <= win_fail && (cur_sb_q.car == car_t'(c));
        err_q[c].bus    <= b_fire && b_err && (track_job.car == car_t'(c));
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
    .rec_car_i       (cur_sb_q.car),
    .rec_jslot_i     (cur_sb_q.jslot),
    .aw_load_i       (issue),
    .aw_car_i        (cur_sb_q.car),
    .aw_jslot_i      (cur_sb_q.jslot),
    .b_done_i        (b_fire),
    .b_car_i         (track_job.car),
    .b_jslot_i       (track_job.jslot),
    .b_err_i         (b_err),
    .bank_sel_o      (bank_sel_o),
    .commit_pending_o(commit_pending_o),
    .job_end_valid_o (job_end_valid_o),
    .job_end_o       (job_end_o)
  );

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `BZF_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                              m_axi_wlast_o})
  `BZF_ASSERT_HANDSHAKE(a_rec_in, rec_valid_i, rec_ready_o, rec_i)
  `BZF_ASSERT(a_wq_room, aw_fire |-> wq_room_ok)
  `BZF_ASSERT(a_wout_room, pipe_valid_q |-> wout_ready)
  `BZF_ASSERT(a_b_expected, b_fire |-> track_valid)
  `BZF_ASSERT(a_time_tracks_port, time_q == time_i)
  `BZF_ASSERT(a_b_id, m_axi_bvalid_i |-> (m_axi_bid_i == '0))
  `BZF_ASSERT(
      a_no_4k_cross,
      m_axi_awvalid_o |-> ((32'(m_axi_awaddr_o[11:0]) + (32'(m_axi_awlen_o) + 32'd1) * BEAT_BYTES) <= 32'd4096))
  `BZF_ASSERT(
      a_no_write_to_held_bank,
      (aw_fire && aw_bank_write_q) |-> !in_bank(
      m_axi_awaddr_o,
      bank_sel_o[aw_job_q.car] ? jobs_i[aw_job_q.car][aw_job_q.jslot].bank1 : jobs_i[aw_job_q.car][aw_job_q.jslot].bank0,
      jobs_i[aw_job_q.car][aw_job_q.jslot].nsub))
  `BZF_ASSERT_KNOWN(a_awvalid_known, m_axi_awvalid_o)
  `BZF_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o)
  `BZF_ASSERT_KNOWN(a_res_valid_known, res_valid_o)
  `BZF_ASSERT_KNOWN(a_job_end_known, job_end_valid_o)
  always_comb begin
    car_out_sum = '0;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      car_out_sum = car_out_sum + 32'(car_out_q[c]);
    end
  end

  `BZF_ASSERT(a_take_free_bank, take_w |-> !bank_taken_q[next_bank_q] && !bank_done_q[next_bank_q])
  `BZF_ASSERT(a_track_matches_carriers, 32'(track_count) == car_out_sum)
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_car_check
    `BZF_ASSERT(a_car_out_no_underflow,
                (b_fire && (track_job.car == car_t'(c))) |-> (car_out_q[c] != '0))
  end
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    `BZF_ASSERT(a_bank_pend_no_underflow, pend_sub[b] |-> (bank_pend_q[b] != '0))
  end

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
