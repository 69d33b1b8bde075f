// Descriptor intake, validation, job slots, deadlines, aborts and carrier enable.
module bzf_sched_jobs
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  cfg_table_t               cfg_i,
  input  logic       [       31:0] time_i,
  input  logic       [NUM_CAR-1:0] ring_valid_i,
  input  desc_t      [NUM_CAR-1:0] ring_desc_i,
  output logic       [NUM_CAR-1:0] ring_pop_o,
  output logic       [NUM_CAR-1:0] ring_flush_o,
  output job_table_t               jobs_o,
  output logic                     job_take_valid_o,
  output job_take_t                job_take_o,
  output err_vec_t                 err_o,
  input  logic       [NUM_CAR-1:0] job_end_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot and the flip of an ending job matter here.
  input  job_end_t   [NUM_CAR-1:0] job_end_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  err_vec_t                 err_wr_i,
  input  logic                     fail_valid_i,      // fill that failed its window or bus
  input  car_t                     fail_car_i,
  input  jslot_t                   fail_jslot_i,
  input  cause_e                   fail_cause_i,
  input  logic       [NUM_CAR-1:0] drained_i,         // no context, record, read or write left
  output logic       [NUM_CAR-1:0] enabled_o,
  output logic       [NUM_CAR-1:0] busy_o,
  output logic       [NUM_CAR-1:0] idle_o,

  // read failures of each job, from fetch flops
  input rd_fail_vec_t rd_fail_i
);

  `include "bzf_assert.svh"

  localparam int unsigned WIDE_W = ADDR_W + 1;

  // address ranges checked at intake
  localparam int unsigned RANGE_H = 0;
  localparam int unsigned RANGE_EXP = 1;
  localparam int unsigned RANGE_STAT = 2;
  localparam int unsigned RANGE_BANK0 = 3;
  localparam int unsigned RANGE_BANK1 = 4;
  localparam int unsigned RANGES = 5;

  typedef logic [WIDE_W-1:0] wide_t;

  job_table_t               jobs_q;
  logic       [NUM_CAR-1:0] enabled_q;
  logic       [NUM_CAR-1:0] disabling_q;
  logic       [NUM_CAR-1:0] pending_q;  // a descriptor of the carrier is being validated
  logic       [NUM_CAR-1:0] ring_flush_q;
  logic                     job_take_valid_q;
  job_take_t                job_take_q;
  err_vec_t                 err_q;

  // CARRIER EVENTS
  logic       [NUM_CAR-1:0] disable_now;
  logic       [NUM_CAR-1:0] slot_free;
  logic       [NUM_CAR-1:0] intake_req;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      disable_now[c] = enabled_q[c] && !disabling_q[c] && !cfg_i[c].enable;
      slot_free[c] = !jobs_q[c][0].valid || !jobs_q[c][1].valid;
      intake_req[c]  = ring_valid_i[c] && enabled_q[c] && cfg_i[c].enable && !disabling_q[c] &&
                       !pending_q[c] && slot_free[c];
    end
  end

  // INTAKE, one carrier per cycle
  logic [NUM_CAR-1:0] intake_gnt;
  logic [  CAR_W-1:0] intake_car;
  logic               intake_valid;

  bzf_rr_arb #(
      .N(NUM_CAR)
  ) u_intake_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (intake_req),
    .accept_i   (intake_valid),
    .gnt_o      (intake_gnt),
    .gnt_idx_o  (intake_car),
    .gnt_valid_o(intake_valid)
  );

  // RING POP
  // The pop leaves from a flop, so the ring's head moves in the cycle after the take. The
  // carrier cannot request again before then, because pending_q is set from that cycle until
  // validation ends.
  logic [NUM_CAR-1:0] ring_pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_pop_q <= '0;
    end else begin
      ring_pop_q <= intake_gnt;
    end
  end

  assign ring_pop_o = ring_pop_q;

  desc_t    take_desc;
  /* verilator lint_off UNUSEDSIGNAL */
  // Shares and the enable of the copied configuration are not part of a job.
  car_cfg_t take_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  jslot_t   take_slot;

  always_comb begin
    take_desc = ring_desc_i[intake_car];
    take_cfg  = cfg_i[intake_car];
    take_slot = jobs_q[intake_car][0].valid ? 1'b1 : 1'b0;
  end

  // HELD BANK
  // The select follows the writer's bank select a cycle late, because it toggles on the job end
  // report. In the cycle of that report it still names the bank that the flipping job did not
  // write, and held_now gives the held bank and select that bank_sel_o already shows.
  typedef struct packed {
    logic  valid;  // set at the carrier's first flip
    page_t page;
  } held_t;

  logic  [NUM_CAR-1:0] held_sel_q;
  held_t [NUM_CAR-1:0] held_q;
  logic  [NUM_CAR-1:0] flip_seen;
  addr_t [NUM_CAR-1:0] flip_bank;
  logic  [NUM_CAR-1:0] held_sel_now;
  held_t [NUM_CAR-1:0] held_now;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      flip_seen[c] = job_end_valid_i[c] && job_end_i[c].flipped;
      flip_bank[c]    = held_sel_q[c] ? jobs_q[c][job_end_i[c].jslot].bank0 :
                                        jobs_q[c][job_end_i[c].jslot].bank1;
      held_sel_now[c] = held_sel_q[c] ^ flip_seen[c];
      held_now[c] = held_q[c];
      if (flip_seen[c]) begin
        held_now[c].valid = 1'b1;
        held_now[c].page  = flip_bank[c][ADDR_W-1:12];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_sel_q <= '0;
      held_q     <= '0;
    end else begin
      held_sel_q <= held_sel_now;
      held_q     <= held_now;
    end
  end

  // OTHER JOB OF EACH CARRIER
  typedef struct packed {
    logic  valid;
    page_t bank0;
    page_t bank1;
  } other_job_t;

  jslot_t     [NUM_CAR-1:0] other_slot;
  other_job_t [NUM_CAR-1:0] other_job;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      other_slot[c]      = jobs_q[c][0].valid ? 1'b0 : 1'b1;
      other_job[c].valid = jobs_q[c][other_slot[c]].valid;
      other_job[c].bank0 = jobs_q[c][other_slot[c]].bank0[ADDR_W-1:12];
      other_job[c].bank1 = jobs_q[c][other_slot[c]].bank1[ADDR_W-1:12];
    end
  end

  // VALIDATION STAGE 1, COPY OF THE NEW JOB'S RANGES
  // The fields that validation reads are registered beside the job slot, so that the range
  // adders start at flops and not behind the slot multiplexer or the intake arbiter. The other
  // job, the held bank and the bank select of every carrier are copied in every cycle, and
  // stage 2 picks the taken carrier's copy of the intake cycle. The held bank and the select
  // are those that bank_sel_o shows in that cycle, a flip reported in it included, and the
  // other job is the one in its slot then. Copying every carrier keeps the intake arbiter off
  // the path into these flops.
  typedef struct packed {
    sub_t  nsub;
    addr_t h_base;
    addr_t exp_base;
    addr_t stat_base;
    addr_t bank0;
    addr_t bank1;
    page_t win_base;
    page_t win_limit;
  } take_job_t;

  typedef struct packed {
    logic  valid;
    page_t bank0;
    page_t bank1;
  } other_banks_t;

  typedef struct packed {
    logic  valid;
    page_t page;
  } held_bank_t;

  logic                       take_valid_q;
  car_t                       take_car_q;
  jslot_t                     take_slot_q;
  take_job_t                  take_job_q;
  other_banks_t [NUM_CAR-1:0] other_all_q;
  held_bank_t   [NUM_CAR-1:0] held_all_q;
  logic         [NUM_CAR-1:0] held_sel_all_q;
  other_banks_t               take_other;
  held_bank_t                 take_held;
  logic                       take_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q   <= 1'b0;
      take_car_q     <= '0;
      take_slot_q    <= '0;
      take_job_q     <= '0;
      other_all_q    <= '0;
      held_all_q     <= '0;
      held_sel_all_q <= '0;
    end else begin
      take_valid_q <= intake_valid;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        other_all_q[c].valid <= other_job[c].valid;
        other_all_q[c].bank0 <= other_job[c].bank0;
        other_all_q[c].bank1 <= other_job[c].bank1;
        held_all_q[c].valid  <= held_now[c].valid;
        held_all_q[c].page   <= held_now[c].page;
      end
      held_sel_all_q <= held_sel_now;
      if (intake_valid) begin
        take_car_q           <= intake_car;
        take_slot_q          <= take_slot;
        take_job_q.nsub      <= take_cfg.nsub;
        take_job_q.h_base    <= take_desc.h_base;
        take_job_q.exp_base  <= take_desc.exp_base;
        take_job_q.stat_base <= take_desc.stat_base;
        take_job_q.bank0     <= take_cfg.bank0;
        take_job_q.bank1     <= take_cfg.bank1;
        take_job_q.win_base  <= take_cfg.win_base;
        take_job_q.win_limit <= take_cfg.win_limit;
      end
    end
  end

  assign take_other = other_all_q[take_car_q];
  assign take_held  = held_all_q[take_car_q];
  assign take_sel   = held_sel_all_q[take_car_q];

  // VALIDATION STAGE 2, RANGE ENDS AND STATIC RULES
  logic                            check_valid_q;
  car_t                            check_car_q;
  jslot_t                          check_slot_q;
  logic                            check_bad_q;
  wide_t     [RANGES-1:RANGE_STAT] check_lo_q;  // starts that the overlaps read
  wide_t     [         RANGES-1:0] check_hi_q;
  logic      [         RANGES-1:0] check_below_q;  // range starts below the window
  wide_t                           check_win_hi_q;
  take_job_t                       new_job;

  // weight ranges of other jobs
  localparam int unsigned WEIGHT_OTHER0 = 0;
  localparam int unsigned WEIGHT_OTHER1 = 1;
  localparam int unsigned WEIGHT_HELD = 2;
  localparam int unsigned WEIGHTS = 3;

  logic  [WEIGHTS-1:0] weight_valid_q;
  page_t [WEIGHTS-1:0] weight_page_q;
  wide_t [WEIGHTS-1:0] weight_hi_q;

  // banks of the new job and the other job, picked by the bank select S
  wide_t               write_lo_q;  // new job's bank 1-S
  wide_t               write_hi_q;
  wide_t               late_lo_q;  // new job's bank S, written if the other job flips first
  wide_t               late_hi_q;
  logic                other_write_valid_q;  // other job's bank 1-S
  page_t               other_write_page_q;
  wide_t               other_write_hi_q;

  function automatic wide_t widen(addr_t addr);
    return {1'b0, addr};
  endfunction

  // The status range end's increment and the range compares work on byte groups, because
  // synthesis builds a plain one of this width as a ripple through every bit. The bank range
  // ends keep a plain increment, which times better in the unit's own runs.
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = (WIDE_W + GROUP_W - 1) / GROUP_W;

  typedef logic [GROUPS*GROUP_W-1:0] grouped_t;

  // Each group is incremented at once, and takes its increment where every lower group is all
  // ones.
  function automatic wide_t plus_one(wide_t value);
    grouped_t grouped;
    /* verilator lint_off UNUSEDSIGNAL */
    // The groups above WIDE_W are padding.
    grouped_t result;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     carry;
    grouped = grouped_t'(value);
    carry   = 1'b1;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      result[g*GROUP_W+:GROUP_W] = carry ? grouped[g*GROUP_W+:GROUP_W] + GROUP_W'(1) :
                                           grouped[g*GROUP_W+:GROUP_W];
      carry = carry && (&grouped[g*GROUP_W+:GROUP_W]);
    end
    return wide_t'(result);
  endfunction

  // Range sizes are narrow, so the end is a narrow add with a carry select into the upper bits
  // of the base.
  localparam int unsigned SIZE_MAX = BANK_W_OFFSET + ((1 << SUB_W) - 1) * SUB_BYTES;
  localparam int unsigned SIZE_W = $clog2(SIZE_MAX + 1);

  typedef logic [SIZE_W-1:0] size_t;

  function automatic size_t sub_bytes(sub_t nsub);
    return size_t'(nsub) * size_t'(SUB_BYTES);
  endfunction

  function automatic wide_t range_end(addr_t base, size_t size);
    logic [SIZE_W:0] low;
    logic [WIDE_W-SIZE_W-1:0] high;
    low  = {1'b0, base[SIZE_W-1:0]} + {1'b0, size};
    high = {1'b0, base[ADDR_W-1:SIZE_W]};
    return {low[SIZE_W] ? high + 1'b1 : high, low[SIZE_W-1:0]};
  endfunction

  // The status size is NUM_SUB x 16 bytes, so its add selects into the base above that width.
  localparam int unsigned STAT_W = SUB_W + 4;

  function automatic wide_t stat_end(addr_t base, sub_t nsub);
    logic [STAT_W:0] low;
    logic [WIDE_W-STAT_W-1:0] high;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the width of the upper bits is taken.
    wide_t high_next;
    /* verilator lint_on UNUSEDSIGNAL */
    low       = {1'b0, base[STAT_W-1:0]} + {1'b0, nsub, 4'h0};
    high      = {1'b0, base[ADDR_W-1:STAT_W]};
    high_next = plus_one(wide_t'(high));
    return {low[STAT_W] ? high_next[WIDE_W-STAT_W-1:0] : high, low[STAT_W-1:0]};
  endfunction

  function automatic addr_t page_addr(page_t page);
    return {page, 12'h000};
  endfunction

  // BANK RANGE ENDS OF EVERY JOB SLOT
  // A slot's banks and NUM_SUB stay as copied while it holds a job, so their range ends are
  // formed from the slot's flops a cycle later and only selected behind the other-slot and
  // taken-carrier multiplexers. The held bank takes the end of the flipping job's bank, and its
  // copy of the intake cycle takes it in the cycle of the flip already.
  wide_t [NUM_CAR-1:0][NUM_JSLOT-1:0][1:0] slot_hi_q;
  wide_t [NUM_CAR-1:0]                     held_hi_q;
  wide_t [NUM_CAR-1:0]                     other0_hi_q;  // copies of the intake cycle
  wide_t [NUM_CAR-1:0]                     other1_hi_q;
  wide_t [NUM_CAR-1:0]                     held_hi_all_q;
  wide_t [NUM_CAR-1:0]                     held_hi_now;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      held_hi_now[c] = flip_seen[c] ?
          slot_hi_q[c][job_end_i[c].jslot][held_sel_q[c] ? 1'b0 : 1'b1] : held_hi_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hi_q     <= '0;
      held_hi_q     <= '0;
      other0_hi_q   <= '0;
      other1_hi_q   <= '0;
      held_hi_all_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
          automatic size_t size = size_t'(BANK_W_OFFSET) + sub_bytes(jobs_q[c][s].nsub);

          slot_hi_q[c][s][0] <= range_end(jobs_q[c][s].bank0, size);
          slot_hi_q[c][s][1] <= range_end(jobs_q[c][s].bank1, size);
        end
        held_hi_q[c]     <= held_hi_now[c];
        other0_hi_q[c]   <= slot_hi_q[c][other_slot[c]][0];
        other1_hi_q[c]   <= slot_hi_q[c][other_slot[c]][1];
        held_hi_all_q[c] <= held_hi_now[c];
      end
    end
  end

  size_t bank_bytes;
  wide_t bank0_hi;
  wide_t bank1_hi;
  wide_t other0_hi;
  wide_t other1_hi;

  assign new_job    = take_job_q;
  assign bank_bytes = size_t'(BANK_W_OFFSET) + sub_bytes(new_job.nsub);
  assign bank0_hi   = range_end(new_job.bank0, bank_bytes);
  assign bank1_hi   = range_end(new_job.bank1, bank_bytes);
  assign other0_hi  = other0_hi_q[take_car_q];
  assign other1_hi  = other1_hi_q[take_car_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q       <= 1'b0;
      check_car_q         <= '0;
      check_slot_q        <= '0;
      check_bad_q         <= 1'b0;
      check_lo_q          <= '0;
      check_hi_q          <= '0;
      check_below_q       <= '0;
      check_win_hi_q      <= '0;
      weight_valid_q      <= '0;
      weight_page_q       <= '0;
      weight_hi_q         <= '0;
      write_lo_q          <= '0;
      write_hi_q          <= '0;
      late_lo_q           <= '0;
      late_hi_q           <= '0;
      other_write_valid_q <= 1'b0;
      other_write_page_q  <= '0;
      other_write_hi_q    <= '0;
    end else begin
      check_valid_q <= take_valid_q;
      if (take_valid_q) begin
        check_car_q <= take_car_q;
        check_slot_q <= take_slot_q;
        check_bad_q    <= (new_job.nsub == '0) || (new_job.nsub > sub_t'(NSUB_MAX)) ||
                          (new_job.h_base[11:0] != '0) || (new_job.bank0[11:0] != '0) ||
                          (new_job.bank1[11:0] != '0) || (new_job.exp_base[6:0] != '0) ||
                          (new_job.stat_base[3:0] != '0);
        check_hi_q[RANGE_H] <= range_end(new_job.h_base, sub_bytes(new_job.nsub));
        check_hi_q[RANGE_EXP] <= range_end(new_job.exp_base, size_t'(EXP_TABLE_BYTES));
        check_lo_q[RANGE_STAT] <= widen(new_job.stat_base);
        check_hi_q[RANGE_STAT] <= stat_end(new_job.stat_base, new_job.nsub);
        check_lo_q[RANGE_BANK0] <= widen(new_job.bank0);
        check_hi_q[RANGE_BANK0] <= bank0_hi;
        check_lo_q[RANGE_BANK1] <= widen(new_job.bank1);
        check_hi_q[RANGE_BANK1] <= bank1_hi;
        check_below_q[RANGE_H] <= new_job.h_base[ADDR_W-1:12] < new_job.win_base;
        check_below_q[RANGE_EXP] <= new_job.exp_base[ADDR_W-1:12] < new_job.win_base;
        check_below_q[RANGE_STAT] <= new_job.stat_base[ADDR_W-1:12] < new_job.win_base;
        check_below_q[RANGE_BANK0] <= new_job.bank0[ADDR_W-1:12] < new_job.win_base;
        check_below_q[RANGE_BANK1] <= new_job.bank1[ADDR_W-1:12] < new_job.win_base;
        check_win_hi_q <= {1'b0, new_job.win_limit, 12'h000};
        weight_valid_q[WEIGHT_OTHER0] <= take_other.valid;
        weight_page_q[WEIGHT_OTHER0] <= take_other.bank0;
        weight_hi_q[WEIGHT_OTHER0] <= other0_hi;
        weight_valid_q[WEIGHT_OTHER1] <= take_other.valid;
        weight_page_q[WEIGHT_OTHER1] <= take_other.bank1;
        weight_hi_q[WEIGHT_OTHER1] <= other1_hi;
        weight_valid_q[WEIGHT_HELD] <= take_held.valid;
        weight_page_q[WEIGHT_HELD] <= take_held.page;
        weight_hi_q[WEIGHT_HELD] <= held_hi_all_q[take_car_q];
        write_lo_q <= widen(take_sel ? new_job.bank0 : new_job.bank1);
        write_hi_q <= take_sel ? bank0_hi : bank1_hi;
        late_lo_q <= widen(take_sel ? new_job.bank1 : new_job.bank0);
        late_hi_q <= take_sel ? bank1_hi : bank0_hi;
        other_write_valid_q <= take_other.valid;
        other_write_page_q <= take_sel ? take_other.bank0 : take_other.bank1;
        other_write_hi_q <= take_sel ? other0_hi : other1_hi;
      end
    end
  end

  // VALIDATION STAGE 3, WINDOW AND OVERLAP COMPARES
  // A status range may not overlap the banks of its own job, of the carrier's other job or the
  // bank that the apply datapath holds. The two banks of the new job may not overlap. The new
  // job writes its bank 1-S, or its bank S if the other job flips first, and that bank may not
  // overlap the held bank or the other job's bank 1-S respectively. Ranges that only touch are
  // accepted.

  // Every byte group is compared at once and the results are merged from the low group up,
  // because a plain compare of this width is built as a ripple through every bit.
  function automatic logic less(wide_t a, wide_t b);
    grouped_t a_grouped;
    grouped_t b_grouped;
    logic     below;
    a_grouped = grouped_t'(a);
    b_grouped = grouped_t'(b);
    below = 1'b0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      below = (a_grouped[g*GROUP_W+:GROUP_W] < b_grouped[g*GROUP_W+:GROUP_W]) ||
          ((a_grouped[g*GROUP_W+:GROUP_W] == b_grouped[g*GROUP_W+:GROUP_W]) && below);
    end
    return below;
  endfunction

  function automatic logic overlaps(wide_t lo_a, wide_t hi_a, wide_t lo_b, wide_t hi_b);
    return less(lo_a, hi_b) && less(lo_b, hi_a);
  endfunction

  logic                check_ok;
  logic                check_kill;
  logic                stat_in_bank;
  logic                write_on_own;
  logic                write_on_held;
  logic                write_on_other;
  wide_t [WEIGHTS-1:0] weight_lo;
  wide_t               other_write_lo;

  always_comb begin
    check_ok = !check_bad_q;
    for (int unsigned r = 0; r < RANGES; r++) begin
      if (check_below_q[r] || less(check_win_hi_q, check_hi_q[r])) begin
        check_ok = 1'b0;
      end
    end
    stat_in_bank = overlaps(
      check_lo_q[RANGE_STAT],
      check_hi_q[RANGE_STAT],
      check_lo_q[RANGE_BANK0],
      check_hi_q[RANGE_BANK0]
    ) || overlaps(
      check_lo_q[RANGE_STAT],
      check_hi_q[RANGE_STAT],
      check_lo_q[RANGE_BANK1],
      check_hi_q[RANGE_BANK1]
    );
    for (int unsigned w = 0; w < WEIGHTS; w++) begin
      weight_lo[w] = widen(page_addr(weight_page_q[w]));
      if (weight_valid_q[w] && overlaps(
              check_lo_q[RANGE_STAT], check_hi_q[RANGE_STAT], weight_lo[w], weight_hi_q[w]
          )) begin
        stat_in_bank = 1'b1;
      end
    end

    // bank overlaps
    write_on_own = overlaps(
      check_lo_q[RANGE_BANK0],
      check_hi_q[RANGE_BANK0],
      check_lo_q[RANGE_BANK1],
      check_hi_q[RANGE_BANK1]
    );
    write_on_held = weight_valid_q[WEIGHT_HELD] &&
        overlaps(write_lo_q, write_hi_q, weight_lo[WEIGHT_HELD], weight_hi_q[WEIGHT_HELD]);
    other_write_lo = widen(page_addr(other_write_page_q));
    write_on_other = other_write_valid_q &&
        overlaps(late_lo_q, late_hi_q, other_write_lo, other_write_hi_q);

    if (stat_in_bank || write_on_own || write_on_held || write_on_other) begin
      check_ok = 1'b0;
    end
    check_kill = disable_now[check_car_q] || disabling_q[check_car_q];
  end

  // DEADLINES
  logic [NUM_CAR-1:0][NUM_JSLOT-1:0] expired;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
        expired[c][s] = $signed(time_i - jobs_q[c][s].deadline) >= 0;
      end
    end
  end

  // JOB SLOTS
  logic   [NUM_CAR-1:0][NUM_JSLOT-1:0] ending;
  logic   [NUM_CAR-1:0][NUM_JSLOT-1:0] abort_now;
  cause_e [NUM_CAR-1:0][NUM_JSLOT-1:0] abort_cause;
  logic   [NUM_CAR-1:0]                deadline_now;

  always_comb begin
    deadline_now = '0;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
        ending[c][s] = job_end_valid_i[c] && (job_end_i[c].jslot == jslot_t'(s));
        abort_now[c][s] = 1'b0;
        abort_cause[c][s] = CAUSE_NONE;
        if (jobs_q[c][s].valid && !jobs_q[c][s].aborted && !ending[c][s]) begin
          if (rd_fail_i[c][s].window) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = CAUSE_WINDOW;
          end else if (rd_fail_i[c][s].bus) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = CAUSE_BUS;
          end else if (fail_valid_i && (fail_car_i == car_t'(c)) &&
                       (fail_jslot_i == jslot_t'(s))) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = fail_cause_i;
          end else if (err_wr_i[c].bus && jobs_q[c][s].running) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = CAUSE_BUS;
          end else if (err_wr_i[c].window && jobs_q[c][s].running) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = CAUSE_WINDOW;
          end else if (expired[c][s]) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = CAUSE_DEADLINE;
            deadline_now[c]   = 1'b1;
          end else if (disable_now[c]) begin
            abort_now[c][s]   = 1'b1;
            abort_cause[c][s] = CAUSE_DISABLE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
          automatic int unsigned other = 1 - s;

          if (ending[c][s]) begin
            jobs_q[c][s].valid   <= 1'b0;
            jobs_q[c][s].running <= 1'b0;
            jobs_q[c][s].aborted <= 1'b0;
            jobs_q[c][s].cause   <= CAUSE_NONE;
          end else if (abort_now[c][s]) begin
            jobs_q[c][s].aborted <= 1'b1;
            jobs_q[c][s].cause   <= abort_cause[c][s];
          end

          // previous job of the carrier ended
          if (jobs_q[c][s].valid && ending[c][other]) begin
            jobs_q[c][s].running <= 1'b1;
          end

          // copy at intake
          if (intake_valid && (intake_car == car_t'(c)) && (take_slot == jslot_t'(s))) begin
            jobs_q[c][s].nsub        <= take_cfg.nsub;
            jobs_q[c][s].h_base      <= take_desc.h_base;
            jobs_q[c][s].exp_base    <= take_desc.exp_base;
            jobs_q[c][s].stat_base   <= take_desc.stat_base;
            jobs_q[c][s].bank0       <= take_cfg.bank0;
            jobs_q[c][s].bank1       <= take_cfg.bank1;
            jobs_q[c][s].deadline    <= take_desc.deadline;
            jobs_q[c][s].tag         <= take_desc.tag;
            jobs_q[c][s].win_base    <= take_cfg.win_base;
            jobs_q[c][s].win_limit   <= take_cfg.win_limit;
            jobs_q[c][s].thr1        <= take_cfg.thr1;
            jobs_q[c][s].thr2        <= take_cfg.thr2;
            jobs_q[c][s].thr3        <= take_cfg.thr3;
            jobs_q[c][s].sigma2_mant <= take_cfg.sigma2_mant;
            jobs_q[c][s].sigma2_exp  <= take_cfg.sigma2_exp;
            jobs_q[c][s].target_mant <= take_cfg.target_mant;
            jobs_q[c][s].target_exp  <= take_cfg.target_exp;
          end

          // accept after validation
          if (check_valid_q && check_ok && !check_kill && (check_car_q == car_t'(c)) &&
              (check_slot_q == jslot_t'(s))) begin
            jobs_q[c][s].valid   <= 1'b1;
            jobs_q[c][s].running <= !jobs_q[c][other].valid || ending[c][other];
            jobs_q[c][s].aborted <= 1'b0;
            jobs_q[c][s].cause   <= CAUSE_NONE;
          end
        end
      end
    end
  end

  // ENABLE, INTAKE STATE AND EVENTS
  logic [NUM_CAR-1:0] slot_used;
  logic [NUM_CAR-1:0] carrier_idle;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      slot_used[c]    = jobs_q[c][0].valid || jobs_q[c][1].valid || pending_q[c];
      carrier_idle[c] = !slot_used[c] && drained_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q        <= '0;
      disabling_q      <= '0;
      pending_q        <= '0;
      ring_flush_q     <= '0;
      job_take_valid_q <= 1'b0;
      job_take_q       <= '0;
      err_q            <= '0;
    end else begin
      ring_flush_q     <= disable_now;
      job_take_valid_q <= check_valid_q && check_ok && !check_kill;
      job_take_q.car   <= check_car_q;
      job_take_q.jslot <= check_slot_q;
      job_take_q.tag   <= jobs_q[check_car_q][check_slot_q].tag;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        err_q[c] <= '0;
        err_q[c].deadline <= deadline_now[c];
        err_q[c].rejected <= check_valid_q && !check_ok && !check_kill &&
                             (check_car_q == car_t'(c));

        if (intake_valid && (intake_car == car_t'(c))) begin
          pending_q[c] <= 1'b1;
        end else if (check_valid_q && (check_car_q == car_t'(c))) begin
          pending_q[c] <= 1'b0;
        end

        if (disable_now[c]) begin
          disabling_q[c] <= 1'b1;
        end else if (carrier_idle[c]) begin
          disabling_q[c] <= 1'b0;
          enabled_q[c]   <= cfg_i[c].enable && !disabling_q[c];
        end
      end
    end
  end

  assign jobs_o           = jobs_q;
  assign ring_flush_o     = ring_flush_q;
  assign job_take_valid_o = job_take_valid_q;
  assign job_take_o       = job_take_q;
  assign err_o            = err_q;
  assign enabled_o        = enabled_q;
  assign busy_o           = slot_used;
  assign idle_o           = carrier_idle;

  // CHECKS
  `BZF_ASSERT_INIT(a_sizes_fit, (SIZE_W < ADDR_W) && (EXP_TABLE_BYTES <= SIZE_MAX))
  `BZF_ASSERT(a_pop_needs_head, (ring_pop_o & ~ring_valid_i) == '0)
  `BZF_ASSERT(a_pop_one_hot, $onehot0(ring_pop_o))
  `BZF_ASSERT(a_pop_after_take, ring_pop_o == $past(intake_gnt))
  `BZF_ASSERT(a_pop_pending, (ring_pop_q & ~pending_q) == '0)
  `BZF_ASSERT(a_no_request_in_pop, (ring_pop_q & intake_req) == '0)
  `BZF_ASSERT(a_no_take_in_pop, (ring_pop_q & intake_gnt) == '0)
  `BZF_ASSERT(a_no_flush_in_pop, (ring_pop_q & ring_flush_q) == '0)
  `BZF_ASSERT(a_take_to_free_slot, intake_valid |-> !jobs_q[intake_car][take_slot].valid)
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_end_check
    `BZF_ASSERT(a_end_of_live_job, job_end_valid_i[c] |-> jobs_q[c][job_end_i[c].jslot].valid)
    `BZF_ASSERT(a_held_at_flip, !$stable(held_q[c]) |-> $past(flip_seen[c]))
    `BZF_ASSERT(a_held_kept, held_q[c].valid |=> held_q[c].valid)
    `BZF_ASSERT(a_flip_in_other_slot,
                (intake_valid && (intake_car == car_t'(c)) && flip_seen[c]) |->
                (other_job[c].valid && (other_slot[c] == job_end_i[c].jslot)))
    for (genvar s = 0; s < NUM_JSLOT; s++) begin : g_rd_fail_check
      `BZF_ASSERT(a_rd_fail_live_job, (rd_fail_i[c][s] != '0) |-> jobs_q[c][s].valid)
    end
  end
  `BZF_ASSERT(a_one_running,
              (check_valid_q && !check_kill) |-> !jobs_q[check_car_q][check_slot_q].valid)
  `BZF_ASSERT_KNOWN(a_jobs_known, {ring_pop_o, ring_flush_o, job_take_valid_o, err_o})

endmodule
