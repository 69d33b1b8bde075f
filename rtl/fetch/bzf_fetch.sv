// Channel estimate reader: fills scratchpad contexts over the AXI4 read channels.
module bzf_fetch
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  input  cfg_table_t               cfg_i,
  input  job_table_t               jobs_i,
  input  logic [NUM_CAR-1:0]       win_commit_i,

  // fills from the scheduler
  input  logic                     fill_valid_i,
  output logic                     fill_ready_o,
  input  fill_req_t                fill_i,
  output logic                     fill_done_valid_o,
  output fill_done_t               fill_done_o,

  output logic [NUM_CAR-1:0]       idle_o,
  output logic [NUM_CAR-1:0]       quiet_o,
  output err_vec_t                 err_o,

  // row writes to the scratchpad
  output logic                     hwr_valid_o,
  output hrow_wr_t                 hwr_o,

  // AXI4 read channels
  output logic                     m_axi_arvalid_o,
  input  logic                     m_axi_arready_i,
  output logic [AXI_ID_W-1:0]      m_axi_arid_o,
  output logic [ADDR_W-1:0]        m_axi_araddr_o,
  output logic [7:0]               m_axi_arlen_o,
  output logic [2:0]               m_axi_arsize_o,
  output logic [1:0]               m_axi_arburst_o,
  output logic                     m_axi_arlock_o,
  output logic [3:0]               m_axi_arcache_o,
  output logic [2:0]               m_axi_arprot_o,
  input  logic                     m_axi_rvalid_i,
  output logic                     m_axi_rready_o,
  input  logic [AXI_ID_W-1:0]      m_axi_rid_i,
  input  logic [AXI_DW-1:0]        m_axi_rdata_i,
  input  logic [1:0]               m_axi_rresp_i,
  input  logic                     m_axi_rlast_i
);

  `include "bzf_assert.svh"

  localparam int unsigned H_BURSTS = SUB_BEATS / BURST_MAX;  // H bursts per fill
  localparam int unsigned STEPS = H_BURSTS + 1;  // the exponent read comes last
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned BURST_BYTES = BURST_MAX * BEAT_BYTES;
  localparam int unsigned ROWS_PER_BURST = BURST_MAX / ROW_BEATS;
  localparam int unsigned ROW_BEAT_W = $clog2(ROW_BEATS);
  localparam int unsigned BEAT_CNT_W = $clog2(BURST_MAX);
  localparam int unsigned LOCAL_W = $clog2(CTX_PER_CAR);
  localparam int unsigned OUT_W = $clog2(RD_OUTSTANDING + 1);
  localparam logic [2:0] AR_SIZE = 3'(BEAT_OFS_W);
  localparam logic [7:0] H_LEN = 8'(BURST_MAX - 1);

  typedef logic [STEP_W-1:0] step_t;

  // one entry per outstanding burst, in issue order
  typedef struct packed {
    ctx_t                  ctx;
    logic                  exp;
    step_t                 step;
    logic [BEAT_OFS_W-1:0] ofs;
  } burst_t;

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

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_fill_state
    assign fill_job[ctx] = jobs_i[ctx / CTX_PER_CAR][jslot_q[ctx]];
    assign stopped[ctx]  = (cause_q[ctx] != CAUSE_NONE) || abort_q[ctx] || fill_job[ctx].aborted;
    assign eligible[ctx] = active_q[ctx] && !stopped[ctx] && (next_q[ctx] != step_t'(STEPS));
    assign complete[ctx] = active_q[ctx] && (stopped[ctx] || (next_q[ctx] == step_t'(STEPS))) &&
                           (next_q[ctx] == done_q[ctx]);
  end

  // OLDEST FILL PER CARRIER
  logic [NUM_CAR-1:0][CTX_PER_CAR-1:0][CTX_PER_CAR-1:0] older_q;  // [car][a][b]: a before b
  logic [NUM_CAR-1:0]                                   car_req;
  logic [NUM_CAR-1:0][LOCAL_W-1:0]                      car_pick;

  always_comb begin
    car_req  = '0;
    car_pick = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      for (int local_ctx = 0; local_ctx < CTX_PER_CAR; local_ctx++) begin
        automatic logic blocked = 1'b0;
        for (int other = 0; other < CTX_PER_CAR; other++) begin
          blocked |= eligible[car*CTX_PER_CAR+other] && older_q[car][other][local_ctx];
        end
        if (eligible[car*CTX_PER_CAR+local_ctx] && !blocked) begin
          car_req[car]  = 1'b1;
          car_pick[car] = LOCAL_W'(local_ctx);
        end
      end
    end
  end

  // BURST SELECTION, round robin between carriers
  logic             cand_valid_q;
  burst_t           cand_q;
  addr_t            cand_addr_q;
  // The arbiter's index output is used, so its one-hot grant is left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CAR-1:0] sel_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  car_t             sel_car;
  logic             sel_any;
  logic             sel_fire;
  ctx_t             sel_ctx;
  addr_t            sel_h_base;
  addr_t            sel_exp_base;
  step_t            sel_step;
  addr_t            sel_exp_byte;
  addr_t            sel_addr;

  assign sel_fire = sel_any && !cand_valid_q;

  bzf_rr_arb #(
    .N(NUM_CAR)
  ) u_car_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (car_req),
    .accept_i   (sel_fire),
    .gnt_o      (sel_gnt),
    .gnt_idx_o  (sel_car),
    .gnt_valid_o(sel_any)
  );

  assign sel_ctx      = ctx_t'({sel_car, car_pick[sel_car]});
  assign sel_h_base   = fill_job[sel_ctx].h_base;
  assign sel_exp_base = fill_job[sel_ctx].exp_base;
  assign sel_step     = next_q[sel_ctx];
  assign sel_exp_byte = sel_exp_base + addr_t'(sub_q[sel_ctx]);

  always_comb begin
    if (sel_step == step_t'(H_BURSTS)) begin
      sel_addr = {sel_exp_byte[ADDR_W-1:BEAT_OFS_W], BEAT_OFS_W'(0)};
    end else begin
      sel_addr = sel_h_base + (addr_t'(sub_q[sel_ctx]) * SUB_BYTES) +
                 (addr_t'(sel_step) * BURST_BYTES);
    end
  end

  // WINDOW CHECK AND ISSUE
  logic             ar_valid_q;
  addr_t            ar_addr_q;
  logic [7:0]       ar_len_q;
  logic             ar_fresh_q;  // first cycle of a burst on AR
  car_t             cand_car;
  job_t             cand_job;
  car_cfg_t         cand_cfg;
  logic [ADDR_W:0]  cand_bytes;
  logic             cand_dead;
  logic             cand_in_window;
  logic             cand_window_fail;
  logic             cand_drop;
  logic             cand_load;
  logic [OUT_W-1:0] outstanding;
  logic             ar_free;

  assign cand_car         = ctx_car(cand_q.ctx);
  assign cand_job         = fill_job[cand_q.ctx];
  assign cand_cfg         = cfg_i[cand_car];
  assign cand_bytes       = cand_q.exp ? (ADDR_W + 1)'(BEAT_BYTES) : (ADDR_W + 1)'(BURST_BYTES);
  assign cand_dead        = stopped[cand_q.ctx];
  assign cand_in_window   = job_range_ok(cand_addr_q, cand_bytes, cand_job, cand_cfg);
  assign cand_window_fail = cand_valid_q && !cand_dead && !cand_in_window;
  assign cand_drop        = cand_valid_q && (cand_dead || !cand_in_window);
  assign ar_free          = !ar_valid_q || m_axi_arready_i;
  assign cand_load        = cand_valid_q && !cand_dead && cand_in_window && ar_free &&
                            (outstanding < OUT_W'(RD_OUTSTANDING));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
      cand_addr_q  <= '0;
    end else if (sel_fire) begin
      cand_valid_q <= 1'b1;
      cand_q.ctx   <= sel_ctx;
      cand_q.exp   <= (sel_step == step_t'(H_BURSTS));
      cand_q.step  <= sel_step;
      cand_q.ofs   <= sel_exp_byte[BEAT_OFS_W-1:0];
      cand_addr_q  <= sel_addr;
    end else if (cand_drop || cand_load) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      ar_fresh_q <= 1'b0;
    end else begin
      ar_fresh_q <= cand_load;
      if (cand_load) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= cand_addr_q;
        ar_len_q   <= cand_q.exp ? 8'd0 : H_LEN;
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = ar_len_q;
  assign m_axi_arsize_o  = AR_SIZE;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;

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
  logic [BEAT_CNT_W-1:0]                 beat_q;  // beat within the burst
  logic [ROW_BEATS-1:0][AXI_DW-1:0]      row_q;
  logic                                  hwr_valid_q;
  ctx_t                                  hwr_ctx_q;
  layer_t                                hwr_row_q;
  logic [ROW_BEAT_W-1:0]                 row_beat;
  logic                                  row_end;
  car_t                                  head_car;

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
          hwr_row_q <= layer_t'(32'(head.step) * ROWS_PER_BURST + 32'(beat_q) / ROW_BEATS);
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

  assign hwr_valid_o        = hwr_valid_q;
  assign hwr_o.addr.car     = ctx_car(hwr_ctx_q);
  assign hwr_o.addr.ctx     = hwr_ctx_q;
  assign hwr_o.addr.row     = hwr_row_q;
  assign hwr_o.data         = hrow_t'(row_q);

  // FILL DONE REPORT
  logic [NUM_CTX-1:0] rep_gnt;
  ctx_t               rep_ctx;
  logic               rep_any;
  logic               fill_done_valid_q;
  fill_done_t         fill_done_q;
  cause_e             rep_cause;

  bzf_rr_arb #(
    .N(NUM_CTX)
  ) u_done_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (complete),
    .accept_i   (rep_any),
    .gnt_o      (rep_gnt),
    .gnt_idx_o  (rep_ctx),
    .gnt_valid_o(rep_any)
  );

  always_comb begin
    if (cause_q[rep_ctx] != CAUSE_NONE) begin
      rep_cause = cause_q[rep_ctx];
    end else if (abort_q[rep_ctx] || fill_job[rep_ctx].aborted) begin
      rep_cause = fill_job[rep_ctx].cause;
    end else begin
      rep_cause = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_done_valid_q <= 1'b0;
      fill_done_q       <= '0;
    end else begin
      fill_done_valid_q <= rep_any;
      if (rep_any) begin
        fill_done_q.ctx   <= rep_ctx;
        fill_done_q.h_exp <= exp_q[rep_ctx];
        fill_done_q.cause <= rep_cause;
      end
    end
  end

  assign fill_done_valid_o = fill_done_valid_q;
  assign fill_done_o       = fill_done_q;

  // FILL TABLE UPDATE
  logic fill_take;

  assign fill_ready_o = run_q && !active_q[fill_i.ctx];
  assign fill_take    = fill_valid_i && fill_ready_o;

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
        automatic step_t answered = step_t'(cand_drop && (cand_q.ctx == ctx_t'(ctx))) +
                                    step_t'(r_last && (head.ctx == ctx_t'(ctx)));

        if (fill_take && (fill_i.ctx == ctx_t'(ctx))) begin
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

  // AGE ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (fill_take) begin
      for (int local_ctx = 0; local_ctx < CTX_PER_CAR; local_ctx++) begin
        older_q[ctx_car(fill_i.ctx)][fill_i.ctx[LOCAL_W-1:0]][local_ctx] <= 1'b0;
        older_q[ctx_car(fill_i.ctx)][local_ctx][fill_i.ctx[LOCAL_W-1:0]] <=
            (local_ctx != int'(fill_i.ctx[LOCAL_W-1:0]));
      end
    end
  end

  // IDLE, QUIET AND ERRORS
  logic [NUM_CAR-1:0][OUT_W-1:0] car_out_q;  // bursts loaded and not finished
  logic [NUM_CAR-1:0][OUT_W-1:0] before_q;  // of those, loaded up to the last window commit
  err_vec_t                      err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      car_out_q <= '0;
      before_q  <= '0;
      err_q     <= '0;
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
        err_q[car].bus    <= r_beat && (m_axi_rresp_i != 2'b00) && (head_car == car_t'(car));
      end
    end
  end

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car_status
    assign idle_o[car]  = !(|active_q[car*CTX_PER_CAR+:CTX_PER_CAR]);
    assign quiet_o[car] = (before_q[car] == '0);
  end

  assign err_o = err_q;

  // CHECKS
  logic [ADDR_W:0] ar_bytes;

  assign ar_bytes = ((ADDR_W + 1)'(m_axi_arlen_o) + (ADDR_W + 1)'(1)) << BEAT_OFS_W;

  `BZF_ASSERT_INIT(a_burst_holds_rows, (BURST_MAX % ROW_BEATS == 0) && (ROW_BEATS > 1))
  `BZF_ASSERT_INIT(a_sub_holds_bursts, SUB_BEATS % BURST_MAX == 0)
  `BZF_ASSERT_KNOWN(a_arvalid_known, m_axi_arvalid_o)
  `BZF_ASSERT_KNOWN(a_fill_ready_known, fill_ready_o)
  `BZF_ASSERT_KNOWN(a_rvalid_known, m_axi_rvalid_i)
  `BZF_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i,
                        {m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o})
  `BZF_ASSERT(a_outstanding_max, outstanding <= OUT_W'(RD_OUTSTANDING))
  `BZF_ASSERT(a_order_room, cand_load |-> order_ready)
  `BZF_ASSERT(a_ar_4k, m_axi_arvalid_o |->
              ((ADDR_W + 1)'(m_axi_araddr_o[11:0]) + ar_bytes <= (ADDR_W + 1)'(4096)))
  `BZF_ASSERT(a_ar_in_window, ar_fresh_q |->
              job_range_ok(m_axi_araddr_o, ar_bytes, $past(cand_job), $past(cand_cfg)))
  `BZF_ASSERT(a_rid_zero, m_axi_rvalid_i |-> (m_axi_rid_i == '0))
  `BZF_ASSERT(a_rready_high, $past(rst_ni) |-> m_axi_rready_o)
  `BZF_ASSERT(a_r_expected, m_axi_rvalid_i |-> head_valid)
  `BZF_ASSERT(a_r_last_in_place, r_beat |->
              (m_axi_rlast_i == (head.exp || (beat_q == BEAT_CNT_W'(BURST_MAX - 1)))))
  `BZF_ASSERT(a_fill_ctx_free, fill_valid_i |-> !active_q[fill_i.ctx])
  `BZF_ASSERT(a_fill_partition, fill_valid_i |-> (ctx_car(fill_i.ctx) == fill_i.car))
  `BZF_ASSERT(a_done_pulse_one, $onehot0(rep_gnt))

endmodule
