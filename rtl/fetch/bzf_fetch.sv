// Channel estimate reader: fills scratchpad contexts over the AXI4 read channels.
module bzf_fetch
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_fetch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input cfg_table_t               cfg_i,
  input job_table_t               jobs_i,
  input logic       [NUM_CAR-1:0] win_commit_i,

  // fills from the scheduler
  input  logic       fill_valid_i,
  output logic       fill_ready_o,
  input  fill_req_t  fill_i,
  output logic       fill_done_valid_o,
  output fill_done_t fill_done_o,

  output logic         [NUM_CAR-1:0] idle_o,
  output logic         [NUM_CAR-1:0] quiet_o,
  output err_vec_t                   err_o,
  output rd_fail_vec_t               rd_fail_o,

  // row writes to the scratchpad
  output logic     hwr_valid_o,
  output hrow_wr_t hwr_o,

  // AXI4 read channels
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
  input  logic                m_axi_rlast_i
);

  `include "bzf_assert.svh"

  localparam int unsigned ROWS_PER_BURST = BURST_MAX / ROW_BEATS;
  localparam int unsigned ROW_BEAT_W = $clog2(ROW_BEATS);
  localparam int unsigned BEAT_CNT_W = $clog2(BURST_MAX);

  logic run_q;  // out of reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // FILL TABLE, one entry per context
  logic   [NUM_CTX-1:0] active_q;
  jslot_t [NUM_CTX-1:0] jslot_q;
  sub_t   [NUM_CTX-1:0] sub_q;
  step_t  [NUM_CTX-1:0] next_q;  // steps selected
  step_t  [NUM_CTX-1:0] done_q;  // steps answered or dropped
  cause_e [NUM_CTX-1:0] cause_q;
  logic   [NUM_CTX-1:0] abort_q;
  exp_t   [NUM_CTX-1:0] exp_q;

  job_t   [NUM_CTX-1:0] fill_job;
  logic   [NUM_CTX-1:0] stopped;
  logic   [NUM_CTX-1:0] eligible;
  logic   [NUM_CTX-1:0] complete;

  // Selection sees an abort a cycle late, from abort_q, to keep the job table off the
  // arbitration path. A burst selected in that cycle is dropped at the candidate.
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_fill_state
    assign fill_job[ctx] = jobs_i[ctx_car(ctx_t'(ctx))][jslot_q[ctx]];
    assign stopped[ctx] = (cause_q[ctx] != CAUSE_NONE) || abort_q[ctx] || fill_job[ctx].aborted;
    assign eligible[ctx] = active_q[ctx] && (cause_q[ctx] == CAUSE_NONE) && !abort_q[ctx] &&
                           (next_q[ctx] != step_t'(STEPS));
    assign complete[ctx] = active_q[ctx] && (stopped[ctx] || (next_q[ctx] == step_t'(STEPS))) &&
                           (next_q[ctx] == done_q[ctx]);
  end

  // BURST ISSUE
  logic               sel_fire;
  ctx_t               sel_ctx;
  burst_t             cand_q;
  car_t               cand_car;
  logic               cand_load;
  logic               cand_drop;
  logic               cand_window_fail;
  logic   [OUT_W-1:0] outstanding;
  logic               fill_take;

  bzf_fetch_issue u_issue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .win_commit_i      (win_commit_i),
    .fill_job_i        (fill_job),
    .sub_i             (sub_q),
    .next_i            (next_q),
    .eligible_i        (eligible),
    .stopped_i         (stopped),
    .fill_take_i       (fill_take),
    .fill_ctx_i        (fill_i.ctx),
    .sel_fire_o        (sel_fire),
    .sel_ctx_o         (sel_ctx),
    .outstanding_i     (outstanding),
    .cand_o            (cand_q),
    .cand_car_o        (cand_car),
    .cand_load_o       (cand_load),
    .cand_drop_o       (cand_drop),
    .cand_window_fail_o(cand_window_fail),
    .m_axi_arvalid_o   (m_axi_arvalid_o),
    .m_axi_arready_i   (m_axi_arready_i),
    .m_axi_arid_o      (m_axi_arid_o),
    .m_axi_araddr_o    (m_axi_araddr_o),
    .m_axi_arlen_o     (m_axi_arlen_o),
    .m_axi_arsize_o    (m_axi_arsize_o),
    .m_axi_arburst_o   (m_axi_arburst_o),
    .m_axi_arlock_o    (m_axi_arlock_o),
    .m_axi_arcache_o   (m_axi_arcache_o),
    .m_axi_arprot_o    (m_axi_arprot_o)
  );

  // OUTSTANDING BURSTS
  logic   r_beat;
  logic   r_last;
  burst_t head;
  logic   head_valid;
  logic   order_ready;

  assign r_beat = m_axi_rvalid_i && m_axi_rready_o;
  assign r_last = r_beat && m_axi_rlast_i;

  bzf_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(RD_OUTSTANDING)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (cand_load),
    .in_ready_o (order_ready),
    .in_data_i  (cand_q),
    .out_valid_o(head_valid),
    .out_ready_i(r_last),
    .out_data_o (head),
    .count_o    (outstanding)
  );

  assign m_axi_rready_o = run_q;

  // ROW ASSEMBLY
  logic   [BEAT_CNT_W-1:0]             beat_q;  // beat within the burst
  logic   [ ROW_BEATS-1:0][AXI_DW-1:0] row_q;
  logic                                hwr_valid_q;
  ctx_t                                hwr_ctx_q;
  layer_t                              hwr_row_q;
  logic   [ROW_BEAT_W-1:0]             row_beat;
  logic                                row_end;
  car_t                                head_car;

  assign row_beat = beat_q[ROW_BEAT_W-1:0];
  assign row_end  = (row_beat == ROW_BEAT_W'(ROW_BEATS - 1));
  assign head_car = ctx_car(head.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      hwr_valid_q <= 1'b0;
      hwr_ctx_q   <= '0;
      hwr_row_q   <= '0;
    end else begin
      hwr_valid_q <= r_beat && !head.exp && row_end;
      if (r_beat) begin
        beat_q <= r_last ? '0 : beat_q + BEAT_CNT_W'(1);
        if (!head.exp && row_end) begin
          hwr_ctx_q <= head.ctx;
          hwr_row_q <= layer_t'({head.step, beat_q[BEAT_CNT_W-1:ROW_BEAT_W]});
        end
      end
    end
  end

  // The last beat of a row and the first beat of the next meet in one cycle, which is safe
  // because the scratchpad takes the row in the cycle that hwr_valid_o is high.
  always_ff @(posedge clk_i) begin
    if (r_beat && !head.exp) begin
      row_q[row_beat] <= m_axi_rdata_i;
    end
  end

  assign hwr_valid_o    = hwr_valid_q;
  assign hwr_o.addr.car = ctx_car(hwr_ctx_q);
  assign hwr_o.addr.ctx = hwr_ctx_q;
  assign hwr_o.addr.row = hwr_row_q;
  assign hwr_o.data     = hrow_t'(row_q);

  // FILL DONE REPORT
  // Completion is registered, and the selected fill is reported a cycle after its selection.
  // The selected context is masked so that it is never selected twice, and its state holds
  // through the report cycle because a new fill can be taken in that cycle at the earliest.
  // The lowest complete context goes first. None is starved, because a context completes
  // again only after its report and a new fill.
  logic       [NUM_CTX-1:0] complete_q;
  logic       [NUM_CTX-1:0] rep_gnt;
  ctx_t                     rep_ctx;
  logic                     rep_any;
  logic                     rep_valid_q;
  ctx_t                     rep_ctx_q;
  cause_e                   rep_cause;
  logic                     fill_done_valid_q;
  fill_done_t               fill_done_q;

  // A burst picked in the cycle an abort arrives is counted one cycle later, so a context
  // can drop out of complete after it was registered; it is reported once complete again.
  logic       [NUM_CTX-1:0] report_cand;

  assign report_cand = complete_q & complete;
  assign rep_gnt     = report_cand & (~report_cand + NUM_CTX'(1));
  assign rep_any     = (report_cand != '0);

  always_comb begin
    rep_ctx = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (rep_gnt[ctx]) begin
        rep_ctx = ctx_t'(ctx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q  <= '0;
      rep_valid_q <= 1'b0;
      rep_ctx_q   <= '0;
    end else begin
      complete_q  <= complete & ~rep_gnt;
      rep_valid_q <= rep_any;
      if (rep_any) begin
        rep_ctx_q <= rep_ctx;
      end
    end
  end

  always_comb begin
    if (cause_q[rep_ctx_q] != CAUSE_NONE) begin
      rep_cause = cause_q[rep_ctx_q];
    end else if (abort_q[rep_ctx_q] || fill_job[rep_ctx_q].aborted) begin
      rep_cause = fill_job[rep_ctx_q].cause;
    end else begin
      rep_cause = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_done_valid_q <= 1'b0;
      fill_done_q       <= '0;
    end else begin
      fill_done_valid_q <= rep_valid_q;
      if (rep_valid_q) begin
        fill_done_q.ctx   <= rep_ctx_q;
        fill_done_q.h_exp <= exp_q[rep_ctx_q];
        fill_done_q.cause <= rep_cause;
      end
    end
  end

  assign fill_done_valid_o = fill_done_valid_q;
  assign fill_done_o       = fill_done_q;

  // FILL TABLE UPDATE
  // Each context decodes its own take from its own active bit, so that the request's context,
  // which comes straight from a scheduler register, does not select active_q on its way to
  // the enables of the whole table.
  logic [NUM_CTX-1:0] fill_here;

  assign fill_ready_o = run_q && !active_q[fill_i.ctx];
  assign fill_take    = fill_valid_i && fill_ready_o;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_fill_here
    assign fill_here[ctx] = fill_valid_i && run_q && !active_q[ctx] && (fill_i.ctx == ctx_t'(ctx));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      jslot_q  <= '0;
      sub_q    <= '0;
      next_q   <= '0;
      done_q   <= '0;
      cause_q  <= {NUM_CTX{CAUSE_NONE}};
      abort_q  <= '0;
      exp_q    <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        automatic logic r_here = r_beat && (head.ctx == ctx_t'(ctx));
        automatic
        step_t
        answered = step_t'(cand_drop && (cand_q.ctx == ctx_t'(ctx))) +
                                    step_t'(r_last && (head.ctx == ctx_t'(ctx)));

        if (fill_here[ctx]) begin
          active_q[ctx] <= 1'b1;
          jslot_q[ctx]  <= fill_i.jslot;
          sub_q[ctx]    <= fill_i.sub;
          next_q[ctx]   <= '0;
          done_q[ctx]   <= '0;
          cause_q[ctx]  <= CAUSE_NONE;
          abort_q[ctx]  <= 1'b0;
          exp_q[ctx]    <= '0;
        end else begin
          if (rep_gnt[ctx]) begin
            active_q[ctx] <= 1'b0;
          end
          if (sel_fire && (sel_ctx == ctx_t'(ctx))) begin
            next_q[ctx] <= next_q[ctx] + step_t'(1);
          end
          done_q[ctx] <= done_q[ctx] + answered;
          if (active_q[ctx] && fill_job[ctx].aborted) begin
            abort_q[ctx] <= 1'b1;
          end
          if (r_here && (m_axi_rresp_i != 2'b00) && (cause_q[ctx] == CAUSE_NONE)) begin
            cause_q[ctx] <= CAUSE_BUS;
          end
          if (cand_window_fail && (cand_q.ctx == ctx_t'(ctx))) begin
            cause_q[ctx] <= CAUSE_WINDOW;
          end
          if (r_here && head.exp) begin
            exp_q[ctx] <= m_axi_rdata_i[8*head.ofs+:8];
          end
        end
      end
    end
  end

  // IDLE, QUIET AND ERRORS
  logic         [NUM_CAR-1:0][OUT_W-1:0] car_out_q;  // bursts loaded and not finished
  logic         [NUM_CAR-1:0][OUT_W-1:0] before_q;  // of those, loaded up to the last window commit
  err_vec_t                              err_q;
  rd_fail_vec_t                          rd_fail_q;  // per job, straight to the job slots
  logic                                  r_error;
  jslot_t                                head_jslot;
  jslot_t                                cand_jslot;

  assign r_error    = r_beat && (m_axi_rresp_i != 2'b00);
  assign head_jslot = jslot_q[head.ctx];
  assign cand_jslot = jslot_q[cand_q.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      car_out_q <= '0;
      before_q  <= '0;
      err_q     <= '0;
      rd_fail_q <= '0;
    end else begin
      for (int car = 0; car < NUM_CAR; car++) begin
        automatic logic up = cand_load && (cand_car == car_t'(car));
        automatic logic down = r_last && (head_car == car_t'(car));
        automatic logic [OUT_W-1:0] out_next = car_out_q[car] + OUT_W'(up) - OUT_W'(down);

        car_out_q[car] <= out_next;
        // Bursts finish in issue order, so the first ones to finish are the older ones.
        if (win_commit_i[car]) begin
          before_q[car] <= out_next;
        end else if (down && (before_q[car] != '0)) begin
          before_q[car] <= before_q[car] - OUT_W'(1);
        end
        err_q[car].window <= cand_window_fail && (cand_car == car_t'(car));
        err_q[car].bus    <= r_error && (head_car == car_t'(car));
        for (int slot = 0; slot < NUM_JSLOT; slot++) begin
          rd_fail_q[car][slot].window <= cand_window_fail && (cand_car == car_t'(car)) &&
                                         (cand_jslot == jslot_t'(slot));
          rd_fail_q[car][slot].bus <= r_error && (head_car == car_t'(car)) &&
                                      (head_jslot == jslot_t'(slot));
        end
      end
    end
  end

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car_status
    assign idle_o[car] = !(|active_q[car*CTX_PER_CAR+:CTX_PER_CAR]) && !(rep_valid_q && (ctx_car(
        rep_ctx_q
    ) == car_t'(car)));
    assign quiet_o[car] = (before_q[car] == '0);
  end

  assign err_o     = err_q;
  assign rd_fail_o = rd_fail_q;

  // CHECKS
  `BZF_ASSERT_INIT(a_burst_holds_rows, (BURST_MAX % ROW_BEATS == 0) && (ROW_BEATS > 1))
  `BZF_ASSERT_INIT(a_sub_holds_bursts, SUB_BEATS % BURST_MAX == 0)
  `BZF_ASSERT_INIT(a_rows_per_burst_power_of_two,
                   ROWS_PER_BURST == (1 << (BEAT_CNT_W - ROW_BEAT_W)))
  `BZF_ASSERT_KNOWN(a_fill_ready_known, fill_ready_o)
  `BZF_ASSERT_KNOWN(a_rvalid_known, m_axi_rvalid_i)
  `BZF_ASSERT(a_outstanding_max, outstanding <= OUT_W'(RD_OUTSTANDING))
  `BZF_ASSERT(a_order_room, cand_load |-> order_ready)
  `BZF_ASSERT(a_rid_zero, m_axi_rvalid_i |-> (m_axi_rid_i == '0))
  `BZF_ASSERT(a_rready_high, $past(rst_ni) |-> m_axi_rready_o)
  `BZF_ASSERT(a_r_expected, m_axi_rvalid_i |-> head_valid)
  `BZF_ASSERT(a_r_last_in_place,
              r_beat |-> (m_axi_rlast_i == (head.exp || (beat_q == BEAT_CNT_W'(BURST_MAX - 1)))))
  `BZF_ASSERT(a_fill_ctx_free, fill_valid_i |-> !active_q[fill_i.ctx])
  `BZF_ASSERT(a_fill_partition, fill_valid_i |-> (ctx_car(fill_i.ctx) == fill_i.car))
  `BZF_ASSERT(a_done_pulse_one, $onehot0(rep_gnt))
  `BZF_ASSERT(a_rd_fail_bus_active, r_error |-> active_q[head.ctx])
  `BZF_ASSERT(a_rd_fail_window_active, cand_window_fail |-> active_q[cand_q.ctx])

endmodule
