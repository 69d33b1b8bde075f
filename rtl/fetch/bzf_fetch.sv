// Channel estimate reader: fills scratchpad contexts over the AXI4 read channels.
module bzf_fetch
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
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

  output logic     [NUM_CAR-1:0] idle_o,
  output logic     [NUM_CAR-1:0] quiet_o,
  output err_vec_t               err_o,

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

  localparam int unsigned H_BURSTS = SUB_BEATS / BURST_MAX;  // H bursts per fill
  localparam int unsigned STEPS = H_BURSTS + 1;  // the exponent read comes last
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned BURST_BYTES = BURST_MAX * BEAT_BYTES;
  localparam int unsigned ROWS_PER_BURST = BURST_MAX / ROW_BEATS;
  localparam int unsigned ROW_BEAT_W = $clog2(ROW_BEATS);
  localparam int unsigned BEAT_CNT_W = $clog2(BURST_MAX);
  localparam int unsigned SUB_BYTES_W = $clog2(SUB_BYTES);
  localparam int unsigned BURST_BYTES_W = $clog2(BURST_BYTES);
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

  // OLDEST FILL PER CARRIER
  logic [NUM_CAR-1:0][CTX_PER_CAR-1:0][CTX_PER_CAR-1:0] older_q;  // [car][a][b]: a before b
  logic [NUM_CAR-1:0]                                   car_req;
  logic [NUM_CAR-1:0][    LOCAL_W-1:0]                  car_pick;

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
  logic                 cand_valid_q;
  burst_t               cand_q;
  addr_t                cand_addr_q;
  logic                 pick_valid_q;
  ctx_t                 pick_ctx_q;
  step_t                pick_step_q;
  logic                 pick_move;
  logic                 part_valid_q;
  logic                 part_move;
  // The arbiter's index output is used, so its one-hot grant is left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [NUM_CAR-1:0] sel_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  car_t                 sel_car;
  logic                 sel_any;
  logic                 sel_fire;
  ctx_t                 sel_ctx;

  assign part_move = part_valid_q && !cand_valid_q;
  assign pick_move = pick_valid_q && (!part_valid_q || part_move);
  assign sel_fire  = sel_any && (!pick_valid_q || pick_move);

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

  assign sel_ctx = ctx_t'({sel_car, car_pick[sel_car]});

  // The arbitration, the job table select and the address adder each take a cycle of their
  // own. A burst whose fill has stopped still moves on and is dropped at the candidate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_ctx_q   <= '0;
      pick_step_q  <= '0;
    end else if (sel_fire) begin
      pick_valid_q <= 1'b1;
      pick_ctx_q   <= sel_ctx;
      pick_step_q  <= next_q[sel_ctx];
    end else if (pick_move) begin
      pick_valid_q <= 1'b0;
    end
  end

  // BURST ADDRESS PARTS
  localparam int unsigned PART_W = SUB_W + $clog2(SUB_BYTES);
  localparam int unsigned HIGH_W = ADDR_W - PART_W;
  localparam int unsigned PAGE_OFS_W = 12;
  localparam int unsigned MID_W = PART_W - PAGE_OFS_W;

  typedef logic [HIGH_W-1:0] high_t;

  ctx_t                 part_ctx_q;
  step_t                part_step_q;
  logic                 part_exp_q;
  high_t                part_high_q;  // upper bits of the H or exponent table base
  logic  [   MID_W-1:0] part_mid_base_q;
  logic  [   MID_W-1:0] part_mid_offset_q;
  logic  [PAGE_OFS_W:0] part_page_q;  // page offset of the base plus the offset, with carry
  page_t                part_win_base_q;
  page_t                part_win_limit_q;
  logic                 pick_exp;
  addr_t                pick_base;

  logic  [  PART_W-1:0] pick_offset;

  assign pick_exp  = (pick_step_q == step_t'(H_BURSTS));
  assign pick_base = pick_exp ? fill_job[pick_ctx_q].exp_base : fill_job[pick_ctx_q].h_base;

  // Subband and burst sizes are powers of two, so the offset is a concatenation.
  always_comb begin
    if (pick_exp) begin
      pick_offset = PART_W'(sub_q[pick_ctx_q]);
    end else begin
      pick_offset = (PART_W'(sub_q[pick_ctx_q]) << SUB_BYTES_W) |
                    (PART_W'(pick_step_q) << BURST_BYTES_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q      <= 1'b0;
      part_ctx_q        <= '0;
      part_step_q       <= '0;
      part_exp_q        <= 1'b0;
      part_high_q       <= '0;
      part_mid_base_q   <= '0;
      part_mid_offset_q <= '0;
      part_page_q       <= '0;
      part_win_base_q   <= '0;
      part_win_limit_q  <= '0;
    end else if (pick_move) begin
      part_valid_q      <= 1'b1;
      part_ctx_q        <= pick_ctx_q;
      part_step_q       <= pick_step_q;
      part_exp_q        <= pick_exp;
      part_high_q       <= pick_base[ADDR_W-1:PART_W];
      part_mid_base_q   <= pick_base[PART_W-1:PAGE_OFS_W];
      part_mid_offset_q <= pick_offset[PART_W-1:PAGE_OFS_W];
      part_page_q       <= {1'b0, pick_base[PAGE_OFS_W-1:0]} + {1'b0, pick_offset[PAGE_OFS_W-1:0]};
      part_win_base_q   <= fill_job[pick_ctx_q].win_base;
      part_win_limit_q  <= fill_job[pick_ctx_q].win_limit;
    end else if (part_move) begin
      part_valid_q <= 1'b0;
    end
  end

  // The offset add is split at the page boundary, the page offset at the pick and the rest
  // here, with a carry select into the upper bits.
  logic  [MID_W:0] part_mid_sum;
  high_t           part_high_next;
  addr_t           part_addr;

  assign part_mid_sum = {1'b0, part_mid_base_q} + {1'b0, part_mid_offset_q} +
                        (MID_W + 1)'(part_page_q[PAGE_OFS_W]);
  assign part_high_next = part_high_q + high_t'(1);
  assign part_addr = {
    part_mid_sum[MID_W] ? part_high_next : part_high_q,
    part_mid_sum[MID_W-1:0],
    part_page_q[PAGE_OFS_W-1:0]
  };

  // WINDOW CHECK AND ISSUE
  logic                 ar_valid_q;
  addr_t                ar_addr_q;
  logic     [      7:0] ar_len_q;
  logic                 ar_fresh_q;  // first cycle of a burst on AR
  car_t                 cand_car;
  job_t                 cand_job;
  car_cfg_t             cand_cfg;
  logic     [     12:0] cand_bytes;
  logic                 cand_dead;
  logic                 cand_in_window;
  logic                 cand_window_fail;
  logic                 cand_drop;
  logic                 cand_load;
  logic     [OUT_W-1:0] outstanding;
  logic                 ar_free;

  // PAGE COMPARES IN TWO HALVES
  localparam int unsigned PAGE_HALF = PAGE_W / 2;

  typedef struct packed {
    logic lt_high;
    logic eq_high;
    logic lt_low;
  } page_cmp_t;

  typedef struct packed {
    page_cmp_t job_base;
    page_cmp_t cfg_base;
    page_cmp_t job_limit;
    page_cmp_t cfg_limit;
    logic      fits;       // the burst stays inside its 4 KiB page
  } window_parts_t;

  function automatic page_cmp_t page_cmp(page_t a, page_t b);
    page_cmp_t result;
    result.lt_high = a[PAGE_W-1:PAGE_HALF] < b[PAGE_W-1:PAGE_HALF];
    result.eq_high = a[PAGE_W-1:PAGE_HALF] == b[PAGE_W-1:PAGE_HALF];
    result.lt_low  = a[PAGE_HALF-1:0] < b[PAGE_HALF-1:0];
    return result;
  endfunction

  function automatic logic page_lt(page_cmp_t cmp);
    return cmp.lt_high || (cmp.eq_high && cmp.lt_low);
  endfunction

  // WINDOW CHECK
  // The check runs in two registered steps and the burst issues from the cycle after. A
  // burst that stays inside one 4 KiB page lies in a page-aligned window exactly when its page
  // does, so pages are compared. A burst that would cross a page counts as outside, which
  // never happens for a job that passed intake. A commit of the carrier's window discards the
  // check, so that a burst checked against the old window is never issued after the commit
  // cycle, where quiet_o would not count it.
  logic          cand_parts_valid_q;
  window_parts_t cand_parts_q;
  window_parts_t cand_parts;
  logic          cand_checked_q;
  logic          cand_in_window_q;
  page_t         cand_win_base_q;  // the job's own window
  page_t         cand_win_limit_q;
  page_t         cand_page;

  assign cand_car   = ctx_car(cand_q.ctx);
  assign cand_job   = fill_job[cand_q.ctx];
  assign cand_cfg   = cfg_i[cand_car];
  assign cand_bytes = cand_q.exp ? 13'(BEAT_BYTES) : 13'(BURST_BYTES);
  assign cand_dead  = stopped[cand_q.ctx];
  assign cand_page  = cand_addr_q[ADDR_W-1:12];

  always_comb begin
    cand_parts.job_base  = page_cmp(cand_page, cand_win_base_q);
    cand_parts.cfg_base  = page_cmp(cand_page, cand_cfg.win_base);
    cand_parts.job_limit = page_cmp(cand_page, cand_win_limit_q);
    cand_parts.cfg_limit = page_cmp(cand_page, cand_cfg.win_limit);
    cand_parts.fits      = (13'(cand_addr_q[11:0]) + cand_bytes) <= 13'd4096;
  end

  assign cand_in_window = !page_lt(
      cand_parts_q.job_base
  ) && !page_lt(
      cand_parts_q.cfg_base
  ) && page_lt(
      cand_parts_q.job_limit
  ) && page_lt(
      cand_parts_q.cfg_limit
  ) && cand_parts_q.fits;
  assign cand_window_fail = cand_valid_q && cand_checked_q && !cand_dead && !cand_in_window_q;
  assign cand_drop = cand_valid_q && (cand_dead || (cand_checked_q && !cand_in_window_q));
  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign cand_load        = cand_valid_q && cand_checked_q && cand_in_window_q && !cand_dead &&
                            ar_free && (outstanding < OUT_W'(RD_OUTSTANDING));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_parts_valid_q <= 1'b0;
      cand_parts_q       <= '0;
      cand_checked_q     <= 1'b0;
      cand_in_window_q   <= 1'b0;
    end else if (part_move || win_commit_i[cand_car]) begin
      cand_parts_valid_q <= 1'b0;
      cand_checked_q     <= 1'b0;
    end else if (cand_valid_q && !cand_parts_valid_q) begin
      cand_parts_valid_q <= 1'b1;
      cand_parts_q       <= cand_parts;
    end else if (cand_valid_q && !cand_checked_q) begin
      cand_checked_q   <= 1'b1;
      cand_in_window_q <= cand_in_window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q     <= 1'b0;
      cand_q           <= '0;
      cand_addr_q      <= '0;
      cand_win_base_q  <= '0;
      cand_win_limit_q <= '0;
    end else if (part_move) begin
      cand_valid_q     <= 1'b1;
      cand_win_base_q  <= part_win_base_q;
      cand_win_limit_q <= part_win_limit_q;
      cand_q.ctx       <= part_ctx_q;
      cand_q.exp       <= part_exp_q;
      cand_q.step      <= part_step_q;
      cand_q.ofs       <= part_addr[BEAT_OFS_W-1:0];
      cand_addr_q      <= part_exp_q ? {part_addr[ADDR_W-1:BEAT_OFS_W], BEAT_OFS_W'(0)} : part_addr;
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
        automatic
        step_t
        answered = step_t'(cand_drop && (cand_q.ctx == ctx_t'(ctx))) +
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
        older_q[ctx_car(
            fill_i.ctx
        )][local_ctx][fill_i.ctx[LOCAL_W-1:0]] <= (local_ctx != int'(fill_i.ctx[LOCAL_W-1:0]));
      end
    end
  end

  // IDLE, QUIET AND ERRORS
  logic     [NUM_CAR-1:0][OUT_W-1:0] car_out_q;  // bursts loaded and not finished
  logic     [NUM_CAR-1:0][OUT_W-1:0] before_q;  // of those, loaded up to the last window commit
  err_vec_t                          err_q;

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
    assign idle_o[car] = !(|active_q[car*CTX_PER_CAR+:CTX_PER_CAR]) && !(rep_valid_q && (ctx_car(
        rep_ctx_q
    ) == car_t'(car)));
    assign quiet_o[car] = (before_q[car] == '0);
  end

  assign err_o = err_q;

  // CHECKS
  logic [ADDR_W:0] ar_bytes;

  assign ar_bytes = ((ADDR_W + 1)'(m_axi_arlen_o) + (ADDR_W + 1)'(1)) << BEAT_OFS_W;

  `BZF_ASSERT_INIT(a_burst_holds_rows, (BURST_MAX % ROW_BEATS == 0) && (ROW_BEATS > 1))
  `BZF_ASSERT_INIT(a_sub_holds_bursts, SUB_BEATS % BURST_MAX == 0)
  `BZF_ASSERT_INIT(
      a_sizes_power_of_two,
      (SUB_BYTES == (1 << SUB_BYTES_W)) && (BURST_BYTES == (1 << BURST_BYTES_W)) && (ROWS_PER_BURST == (1 << (BEAT_CNT_W - ROW_BEAT_W))))
  `BZF_ASSERT_KNOWN(a_arvalid_known, m_axi_arvalid_o)
  `BZF_ASSERT_KNOWN(a_fill_ready_known, fill_ready_o)
  `BZF_ASSERT_KNOWN(a_rvalid_known, m_axi_rvalid_i)
  `BZF_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o, m_axi_arlen_o,
                                                                 m_axi_arsize_o, m_axi_arburst_o})
  `BZF_ASSERT(a_outstanding_max, outstanding <= OUT_W'(RD_OUTSTANDING))
  `BZF_ASSERT(a_order_room, cand_load |-> order_ready)
  `BZF_ASSERT(
      a_ar_4k,
      m_axi_arvalid_o |-> ((ADDR_W + 1)'(m_axi_araddr_o[11:0]) + ar_bytes <= (ADDR_W + 1)'(4096)))
  `BZF_ASSERT(a_ar_in_window, ar_fresh_q |-> job_range_ok(m_axi_araddr_o, ar_bytes,
                                                          $past(cand_job), $past(cand_cfg)))
  `BZF_ASSERT(a_rid_zero, m_axi_rvalid_i |-> (m_axi_rid_i == '0))
  `BZF_ASSERT(a_rready_high, $past(rst_ni) |-> m_axi_rready_o)
  `BZF_ASSERT(a_r_expected, m_axi_rvalid_i |-> head_valid)
  `BZF_ASSERT(a_r_last_in_place,
              r_beat |-> (m_axi_rlast_i == (head.exp || (beat_q == BEAT_CNT_W'(BURST_MAX - 1)))))
  `BZF_ASSERT(a_fill_ctx_free, fill_valid_i |-> !active_q[fill_i.ctx])
  `BZF_ASSERT(a_fill_partition, fill_valid_i |-> (ctx_car(fill_i.ctx) == fill_i.car))
  `BZF_ASSERT(a_done_pulse_one, $onehot0(rep_gnt))

endmodule
