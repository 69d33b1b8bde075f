// Writer issue side: item selection, step addresses, window checks, the AW channel and bank release.
module bzf_wr_issue
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned WQ_DEPTH = 4,  // accepted bursts awaiting their data
  localparam int unsigned W_BURSTS = SUB_BEATS / BURST_MAX,
  localparam int unsigned BURST_IDX_W = $clog2(W_BURSTS),
  localparam int unsigned REC_BITS = REC_BYTES * 8,
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1)
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     run_i,
  input cfg_table_t               cfg_i,
  input job_table_t               jobs_i,
  input logic       [NUM_CAR-1:0] win_commit_i,
  input logic       [NUM_CAR-1:0] bank_sel_i,

  // weight buffer banks
  input  logic      [1:0] buf_full_i,
  input  sb_t       [1:0] buf_sb_i,
  input  rec_info_t [1:0] buf_info_i,
  input  logic      [1:0] read_done_i,   // last beat of a burst read from the bank
  output logic      [1:0] buf_release_o,

  // scheduler records
  input  logic     rec_valid_i,
  output logic     rec_ready_o,
  input  rec_req_t rec_i,

  // AW channel and the burst descriptor for the W side
  output logic                    aw_valid_o,
  input  logic                    aw_ready_i,
  output addr_t                   aw_addr_o,
  output logic  [            7:0] aw_len_o,
  output logic                    desc_ram_o,      // burst from the weight buffer
  output logic                    desc_bank_o,
  output logic  [BURST_IDX_W-1:0] desc_burst_o,
  output logic                    desc_rec_o,      // single beat: record, else exponent
  output logic  [ BEAT_OFS_W-1:0] desc_lane_o,
  output logic  [   REC_BITS-1:0] desc_payload_o,
  input  logic  [   WQ_CNT_W-1:0] wq_count_i,
  input  logic                    out_room_i,      // room to track one more response

  // item state and events
  output logic   issue_o,     // a write is loaded into AW
  output logic   finish_o,    // the item's record is issued or dropped
  output logic   win_fail_o,  // a step failed its window check
  output logic   cur_valid_o,
  output sb_t    cur_sb_o,
  output result_e res_result_o,
  output cause_e  res_cause_o
);

  `include "bzf_assert.svh"

  localparam int unsigned BURST_BYTES = BURST_MAX * BEAT_BYTES;
  localparam int unsigned STEP_W = $clog2(W_BURSTS + 2);
  localparam logic [STEP_W-1:0] STEP_EXP = STEP_W'(W_BURSTS);
  localparam logic [STEP_W-1:0] STEP_REC = STEP_W'(W_BURSTS + 1);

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

  // A write of bytes at addr that touches the bank range of a job.
  function automatic logic touches_bank(addr_t addr, logic [ADDR_W:0] bytes, addr_t base,
                                        sub_t nsub);
    logic [ADDR_W:0] top;
    top = {1'b0, base} + (ADDR_W + 1)'(BANK_W_OFFSET) + (ADDR_W + 1)'(nsub) * SUB_BYTES;
    return ({1'b0, addr} < top) && (({1'b0, addr} + bytes) > {1'b0, base});
  endfunction

  // ITEM SELECTION
  // Weight subbands and scheduler records alternate when both wait.
  logic                                  cur_valid_q;
  logic                                  cur_weights_q;
  logic                                  cur_bank_q;
  sb_t                                   cur_sb_q;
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
  assign w_pending   = buf_full_i[next_bank_q] && !bank_taken_q[next_bank_q];
  assign take_w      = run_i && !cur_valid_q && w_pending && (!rec_valid_i || !prefer_rec_q);
  assign take_rec    = run_i && !cur_valid_q && rec_valid_i && (!w_pending || prefer_rec_q);
  assign rec_ready_o = take_rec;

  // STEP BASES
  // Every write stays inside one 4 KiB page and the banks are page aligned, so addresses
  // are formed as a page and an offset. The job's bank and status base are selected into
  // registers with the record's offset, the three bases of the item follow a cycle later,
  // and the step address a cycle after that. They change with the item only, so
  // base_ready_q waits two cycles after a new item.
  localparam int unsigned OFS_W = 12;
  localparam int unsigned PAGE_BITS = ADDR_W - OFS_W;
  localparam int unsigned PAGE_LOW_W = PAGE_BITS / 2;
  localparam int unsigned PAGE_HIGH_W = PAGE_BITS - PAGE_LOW_W;

  function automatic logic [PAGE_LOW_W-1:0] bank_step(sub_t sub);
    return PAGE_LOW_W'((BANK_W_OFFSET + 32'(sub) * SUB_BYTES) >> OFS_W);
  endfunction

  job_t                      cur_job;
  car_cfg_t                  cur_cfg;
  addr_t                     write_bank;
  logic      [PAGE_BITS-1:0] sel_bank_q;  // page of the bank written by the item
  logic      [PAGE_BITS-1:0] sel_stat_q;  // page of the job's status base
  logic      [      OFS_W:0] sel_rec_ofs_q;  // record offset in that page, with its carry
  sub_t                      sel_sub_q;
  logic                      sel_ready_q;
  logic                      sel_bank_carry_q;  // bank page plus step carries into the upper half
  logic                      sel_stat_ones_q;  // lower half of the status page is all ones
  logic      [ PAGE_LOW_W:0] bank_low_sum;
  addr_t                     base_w_q;  // first burst of the subband
  addr_t                     base_rec_q;  // status record
  addr_t                     base_exp_q;  // exponent byte
  logic                      base_ready_q;
  logic                      item_change;
  addr_t                     step_addr;
  logic      [      OFS_W:0] burst_ofs;
  logic                      step_is_w;
  logic                      step_is_rec;
  logic                      range_ok;
  logic                      job_aborted;
  rec_info_t                 rec_info;

  assign cur_job      = jobs_i[cur_sb_q.car][cur_sb_q.jslot];
  assign cur_cfg      = cfg_i[cur_sb_q.car];
  assign write_bank   = bank_sel_i[cur_sb_q.car] ? cur_job.bank0 : cur_job.bank1;
  assign step_is_w    = (cur_step_q < STEP_EXP);
  assign step_is_rec  = (cur_step_q == STEP_REC);
  assign job_aborted  = cur_job.aborted;

  // The page sums are split into halves whose carry between them is registered with the
  // selection, so that no path ripples through the whole page number.
  assign bank_low_sum = {1'b0, write_bank[OFS_W+:PAGE_LOW_W]} + {1'b0, bank_step(cur_sb_q.sub)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_bank_q       <= '0;
      sel_stat_q       <= '0;
      sel_rec_ofs_q    <= '0;
      sel_sub_q        <= '0;
      sel_ready_q      <= 1'b0;
      sel_bank_carry_q <= 1'b0;
      sel_stat_ones_q  <= 1'b0;
      base_w_q         <= '0;
      base_rec_q       <= '0;
      base_exp_q       <= '0;
      base_ready_q     <= 1'b0;
    end else begin
      sel_bank_q <= write_bank[ADDR_W-1:OFS_W];
      sel_stat_q <= cur_job.stat_base[ADDR_W-1:OFS_W];
      sel_rec_ofs_q <= (OFS_W + 1)'(cur_job.stat_base[OFS_W-1:0]) +
                       (OFS_W + 1)'(32'(cur_sb_q.sub) * REC_BYTES);
      sel_sub_q <= cur_sb_q.sub;
      sel_ready_q <= cur_valid_q && !item_change;
      sel_bank_carry_q <= bank_low_sum[PAGE_LOW_W];
      sel_stat_ones_q <= &cur_job.stat_base[OFS_W+:PAGE_LOW_W];

      base_w_q <= {
        sel_bank_q[PAGE_LOW_W+:PAGE_HIGH_W] + PAGE_HIGH_W'(sel_bank_carry_q),
        sel_bank_q[PAGE_LOW_W-1:0] + bank_step(sel_sub_q),
        OFS_W'(32'(sel_sub_q) * SUB_BYTES)
      };
      base_rec_q <= {
        sel_stat_q[PAGE_LOW_W+:PAGE_HIGH_W] + PAGE_HIGH_W'(sel_rec_ofs_q[OFS_W] && sel_stat_ones_q),
        sel_stat_q[PAGE_LOW_W-1:0] + PAGE_LOW_W'(sel_rec_ofs_q[OFS_W]),
        sel_rec_ofs_q[OFS_W-1:0]
      };
      base_exp_q <= {sel_bank_q, OFS_W'(sel_sub_q)};
      base_ready_q <= sel_ready_q && cur_valid_q && !item_change;
    end
  end

  assign burst_ofs = (OFS_W + 1)'(base_w_q[OFS_W-1:0]) + (OFS_W + 1)'(32'(cur_step_q) * BURST_BYTES);

  always_comb begin
    if (step_is_w) begin
      step_addr = {base_w_q[ADDR_W-1:OFS_W], burst_ofs[OFS_W-1:0]};
    end else if (step_is_rec) begin
      step_addr = base_rec_q;
    end else begin
      step_addr = base_exp_q;
    end
  end

  // The step address and the item's window pages are registered, then the window is
  // intersected and the page checked, so a step issues at the earliest two cycles after its
  // step changed, and four after its item changed. A commit of the carrier's window
  // discards the held check for three cycles, so that no write checked against the old
  // window issues after the commit cycle, where quiet_o would not count it.
  addr_t               step_addr_q;
  logic                step_ready_q;  // step_addr_q belongs to the current step
  page_t               sel_job_low_q;  // window pages of the item's job and carrier
  page_t               sel_job_high_q;
  page_t               sel_cfg_low_q;
  page_t               sel_cfg_high_q;
  page_t               win_low_q;  // first page of the item's window
  page_t               win_high_q;  // page after its window
  logic                range_ok_q;
  logic                check_ready_q;  // range_ok_q belongs to the current step and window
  logic  [NUM_CAR-1:0] win_commit_q;  // a window commit in one of the last two cycles
  logic  [NUM_CAR-1:0] win_commit_early_q;
  logic                step_change;
  page_t               step_page;

  assign step_page = step_addr_q[ADDR_W-1:OFS_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_addr_q        <= '0;
      step_ready_q       <= 1'b0;
      sel_job_low_q      <= '0;
      sel_job_high_q     <= '0;
      sel_cfg_low_q      <= '0;
      sel_cfg_high_q     <= '0;
      win_low_q          <= '0;
      win_high_q         <= '0;
      range_ok_q         <= 1'b0;
      check_ready_q      <= 1'b0;
      win_commit_q       <= '0;
      win_commit_early_q <= '0;
    end else begin
      step_addr_q <= step_addr;
      step_ready_q <= base_ready_q && cur_valid_q && !step_change;
      sel_job_low_q <= cur_job.win_base;
      sel_job_high_q <= cur_job.win_limit;
      sel_cfg_low_q <= cur_cfg.win_base;
      sel_cfg_high_q <= cur_cfg.win_limit;
      win_low_q <= max_page(sel_job_low_q, sel_cfg_low_q);
      win_high_q <= min_page(sel_job_high_q, sel_cfg_high_q);
      range_ok_q <= (step_page >= win_low_q) && (step_page < win_high_q);
      win_commit_early_q <= win_commit_i;
      win_commit_q <= win_commit_i | win_commit_early_q;
      check_ready_q <= step_ready_q && !step_change && !win_commit_i[cur_sb_q.car] &&
                       !win_commit_q[cur_sb_q.car];
    end
  end

  assign range_ok = range_ok_q;

  logic [ADDR_W:0] step_bytes;

  always_comb begin
    if (step_is_w) begin
      step_bytes = (ADDR_W + 1)'(BURST_BYTES);
    end else if (step_is_rec) begin
      step_bytes = (ADDR_W + 1)'(REC_BYTES);
    end else begin
      step_bytes = (ADDR_W + 1)'(1);
    end
  end


  // A weight subband whose job was aborted before its record went out reports stale.
  always_comb begin
    rec_info = cur_info_q;
    if (cur_weights_q && (cur_drop_q || job_aborted)) begin
      rec_info.result = RES_STALE;
      rec_info.cause  = cur_job.cause;
    end
  end

  // STEP ACTIONS
  logic               aw_valid_q;
  addr_t              aw_addr_q;
  logic    [     7:0] aw_len_q;
  job_id_t            aw_job_q;
  logic    [ADDR_W:0] aw_bytes_q;
  logic               aw_fire;
  logic               aw_free;
  logic               can_step;
  logic               issue;
  logic               skip_to_rec;
  logic               finish;
  logic               win_fail;

  assign aw_fire = aw_valid_q && aw_ready_i;
  assign aw_free = !aw_valid_q || aw_ready_i;
  assign item_change = take_w || take_rec || finish;
  assign step_change = item_change || skip_to_rec || issue || win_fail;
  assign can_step = cur_valid_q && check_ready_q && aw_free && out_room_i &&
                    ((32'(wq_count_i) + 32'(aw_valid_q)) < WQ_DEPTH);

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
        cur_sb_q      <= buf_sb_i[next_bank_q];
        cur_info_q    <= buf_info_i[next_bank_q];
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
      aw_valid_q     <= 1'b0;
      aw_addr_q      <= '0;
      aw_len_q       <= '0;
      aw_job_q       <= '0;
      aw_bytes_q     <= '0;
      desc_ram_o     <= 1'b0;
      desc_bank_o    <= 1'b0;
      desc_burst_o   <= '0;
      desc_rec_o     <= 1'b0;
      desc_lane_o    <= '0;
      desc_payload_o <= '0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
      aw_addr_q <= {step_addr_q[ADDR_W-1:BEAT_OFS_W], BEAT_OFS_W'(0)};
      aw_len_q <= step_is_w ? 8'(BURST_MAX - 1) : 8'd0;
      aw_job_q <= '{car: cur_sb_q.car, jslot: cur_sb_q.jslot};
      aw_bytes_q <= step_bytes;
      desc_ram_o <= step_is_w;
      desc_bank_o <= cur_bank_q;
      desc_burst_o <= BURST_IDX_W'(cur_step_q);
      desc_rec_o <= step_is_rec;
      desc_lane_o <= step_addr_q[BEAT_OFS_W-1:0];
      desc_payload_o <= step_is_rec ? record_bits(
          rec_info, cur_sb_q.sub, cur_job.tag[15:0]
      ) : REC_BITS'(cur_info_q.e_out);
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_addr_o  = aw_addr_q;
  assign aw_len_o   = aw_len_q;

  // BUFFER RELEASE
  // A bank is handed back once the issuer has left its subband and every burst taken
  // from it has read its last beat.
  logic [1:0] pend_add;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_taken_q <= '0;
      bank_done_q  <= '0;
      bank_pend_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        bank_pend_q[b] <= bank_pend_q[b] + (BURST_IDX_W + 1)'(pend_add[b]) -
                          (BURST_IDX_W + 1)'(read_done_i[b]);
        if (buf_release_o[b]) begin
          bank_taken_q[b] <= 1'b0;
        end else if (take_w && (next_bank_q == 1'(b))) begin
          bank_taken_q[b] <= 1'b1;
        end
        if (buf_release_o[b]) begin
          bank_done_q[b] <= 1'b0;
        end else if (finish && cur_weights_q && (cur_bank_q == 1'(b))) begin
          bank_done_q[b] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      pend_add[b]      = issue && step_is_w && (cur_bank_q == 1'(b));
      buf_release_o[b] = bank_done_q[b] && (bank_pend_q[b] == '0);
    end
  end

  assign issue_o      = issue;
  assign finish_o     = finish;
  assign win_fail_o   = win_fail;
  assign cur_valid_o  = cur_valid_q;
  assign cur_sb_o     = cur_sb_q;
  assign res_result_o = rec_info.result;
  assign res_cause_o  = rec_info.cause;

  // CHECKS
  // Intake keeps status ranges off every bank in use and the bank that a job writes off the
  // held bank, so no write of any kind may touch the bank that the apply datapath holds.
  `BZF_ASSERT_HANDSHAKE(a_aw, aw_valid_o, aw_ready_i, {aw_addr_o, aw_len_o})
  `BZF_ASSERT_HANDSHAKE(a_rec_in, rec_valid_i, rec_ready_o, rec_i)
  `BZF_ASSERT(
      a_no_write_to_held_bank,
      aw_fire |-> !touches_bank(
      aw_addr_q, aw_bytes_q,
      bank_sel_i[aw_job_q.car] ? jobs_i[aw_job_q.car][aw_job_q.jslot].bank1 : jobs_i[aw_job_q.car][aw_job_q.jslot].bank0,
      jobs_i[aw_job_q.car][aw_job_q.jslot].nsub))
  `BZF_ASSERT_INIT(a_bank_step_fits,
                   ((BANK_W_OFFSET + (2 ** SUB_W - 1) * SUB_BYTES) >> OFS_W) < 2 ** PAGE_LOW_W)
  `BZF_ASSERT(a_take_free_bank, take_w |-> !bank_taken_q[next_bank_q] && !bank_done_q[next_bank_q])
  `BZF_ASSERT(a_step_from_base, step_ready_q |-> base_ready_q && sel_ready_q)
  `BZF_ASSERT(a_bank_page_aligned, cur_valid_q |-> (write_bank[OFS_W-1:0] == '0))
  `BZF_ASSERT(a_burst_in_page, base_ready_q && step_is_w |-> !burst_ofs[OFS_W])

  // The page check equals the byte range check of the job, because no write crosses a page.
`ifndef SYNTHESIS
  logic full_ok_q;

  always_ff @(posedge clk_i) begin
    full_ok_q <= job_range_ok(step_addr_q, step_bytes, cur_job, cur_cfg);
  end

  `BZF_ASSERT(a_page_check_exact, check_ready_q |-> (range_ok_q == full_ok_q))
`endif
  `BZF_ASSERT_KNOWN(a_awvalid_known, aw_valid_o)
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    `BZF_ASSERT(a_bank_pend_no_underflow, read_done_i[b] |-> (bank_pend_q[b] != '0))
  end
  `BZF_COVER(c_record_write, aw_fire && !desc_ram_o && desc_rec_o)

endmodule
