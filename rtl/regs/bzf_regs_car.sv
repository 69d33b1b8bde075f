// Register block, descriptor ring and job slot records of one carrier.
module bzf_regs_car
  import bzf_pkg::*;
#(
  parameter int unsigned OFFSET_W = 9
) (
  input logic clk_i,
  input logic rst_ni,

  // register access, already decoded to this block
  input  logic                wr_en_i,
  input  logic [OFFSET_W-1:0] wr_offset_i,
  input  logic [        31:0] wr_data_i,
  input  logic [         3:0] wr_strb_i,
  output logic                wr_mapped_o,
  input  logic [OFFSET_W-1:0] rd_offset_i,
  output logic [        31:0] rd_data_o,
  output logic                rd_mapped_o,

  // engine side
  output car_cfg_t             cfg_o,
  output logic                 win_commit_o,
  output logic                 ring_valid_o,
  output desc_t                ring_desc_o,
  input  logic                 ring_pop_i,
  input  logic                 ring_flush_i,
  input  logic                 job_take_valid_i,
  input  jslot_t               job_take_jslot_i,
  input  logic          [31:0] job_take_tag_i,
  input  logic                 res_valid_i,
  input  res_evt_t             res_i,
  input  logic                 job_end_valid_i,
  input  job_end_t             job_end_i,
  input  sched_status_t        sched_status_i,
  input  logic                 commit_pending_i,
  input  logic                 bank_sel_i,
  input  logic                 quiet_i,
  input  err_evt_t             err_i,

  // interrupt events, set in IRQ_STATUS in the next cycle
  output logic irq_commit_o,
  output logic irq_stale_o,
  output logic irq_error_o
);

  `include "bzf_assert.svh"

  // REGISTER OFFSETS
  localparam logic [OFFSET_W-1:0] OFS_CTRL = 'h000;
  localparam logic [OFFSET_W-1:0] OFS_STATUS = 'h004;
  localparam logic [OFFSET_W-1:0] OFS_ERROR = 'h008;
  localparam logic [OFFSET_W-1:0] OFS_COMMIT = 'h00C;
  localparam logic [OFFSET_W-1:0] OFS_WIN_BASE = 'h010;
  localparam logic [OFFSET_W-1:0] OFS_WIN_LIMIT = 'h014;
  localparam logic [OFFSET_W-1:0] OFS_WIN_COMMIT = 'h018;
  localparam logic [OFFSET_W-1:0] OFS_BANK0_LO = 'h020;
  localparam logic [OFFSET_W-1:0] OFS_BANK0_HI = 'h024;
  localparam logic [OFFSET_W-1:0] OFS_BANK1_LO = 'h028;
  localparam logic [OFFSET_W-1:0] OFS_BANK1_HI = 'h02C;
  localparam logic [OFFSET_W-1:0] OFS_NUM_SUB = 'h030;
  localparam logic [OFFSET_W-1:0] OFS_SHARES = 'h034;
  localparam logic [OFFSET_W-1:0] OFS_THRESH1 = 'h038;
  localparam logic [OFFSET_W-1:0] OFS_THRESH2 = 'h03C;
  localparam logic [OFFSET_W-1:0] OFS_THRESH3 = 'h040;
  localparam logic [OFFSET_W-1:0] OFS_SIGMA2 = 'h044;
  localparam logic [OFFSET_W-1:0] OFS_TARGET = 'h048;
  localparam logic [OFFSET_W-1:0] OFS_RING_HEAD = 'h04C;
  localparam logic [OFFSET_W-1:0] OFS_RING_TAIL = 'h050;
  localparam logic [OFFSET_W-1:0] OFS_WIN_CUR_BASE = 'h054;
  localparam logic [OFFSET_W-1:0] OFS_WIN_CUR_LIM = 'h058;

  localparam int unsigned RING_PTR_W = 3;
  localparam int unsigned ENTRY_W = $clog2(RING_DEPTH);
  localparam int unsigned JOB_WORDS = 7;  // SUMMARY, TAG, RESULT0 to RESULT4
  localparam int unsigned RESULT_BITS = 2 * NSUB_MAX;
  localparam int unsigned RESULT_WORDS = (RESULT_BITS + 31) / 32;

  typedef logic [RING_PTR_W-1:0] ring_ptr_t;

  typedef struct packed {
    job_state_e             state;
    cause_e                 cause;
    logic                   failed;      // first_fail holds a subband
    sub_t                   first_fail;
    sub_t                   count;
    logic [31:0]            tag;
    logic [RESULT_BITS-1:0] results;
  } record_t;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] ring_word(desc_t desc, logic [2:0] word);
    case (word)
      3'd0:    return desc.h_base[31:0];
      3'd1:    return 32'(desc.h_base[ADDR_W-1:32]);
      3'd2:    return desc.exp_base[31:0];
      3'd3:    return 32'(desc.exp_base[ADDR_W-1:32]);
      3'd4:    return desc.stat_base[31:0];
      3'd5:    return 32'(desc.stat_base[ADDR_W-1:32]);
      3'd6:    return desc.deadline;
      default: return desc.tag;
    endcase
  endfunction

  function automatic desc_t ring_write(desc_t desc, logic [2:0] word, logic [31:0] value);
    desc_t result;
    result = desc;
    case (word)
      3'd0:    result.h_base[31:0] = value;
      3'd1:    result.h_base[ADDR_W-1:32] = value[ADDR_W-33:0];
      3'd2:    result.exp_base[31:0] = value;
      3'd3:    result.exp_base[ADDR_W-1:32] = value[ADDR_W-33:0];
      3'd4:    result.stat_base[31:0] = value;
      3'd5:    result.stat_base[ADDR_W-1:32] = value[ADDR_W-33:0];
      3'd6:    result.deadline = value;
      default: result.tag = value;
    endcase
    return result;
  endfunction

  // The failed flag of a record is internal and never read back.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] job_word(record_t record, logic [2:0] word);
    logic [RESULT_WORDS*32-1:0] results;
    results = (RESULT_WORDS * 32)'(record.results);
    case (word)
      3'd0:
      return {8'd0, 1'b0, record.count, 1'b0, record.first_fail, 3'd0, record.cause, record.state};
      3'd1: return record.tag;
      3'd2: return results[31:0];
      3'd3: return results[63:32];
      3'd4: return results[95:64];
      3'd5: return results[127:96];
      default: return results[159:128];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE
  logic                    enable_q;
  page_t                   win_base_q;
  page_t                   win_limit_q;
  page_t                   win_cur_base_q;
  page_t                   win_cur_limit_q;
  addr_t                   bank0_q;
  addr_t                   bank1_q;
  sub_t                    num_sub_q;
  logic      [       15:0] shares_q;
  logic      [  THR_W-1:0] thresh1_q;
  logic      [  THR_W-1:0] thresh2_q;
  logic      [  THR_W-1:0] thresh3_q;
  logic      [       23:0] sigma2_q;
  logic      [       23:0] target_q;
  ring_ptr_t               head_q;
  ring_ptr_t               tail_q;
  desc_t                   ring_q          [RING_DEPTH];
  logic      [        4:0] error_q;
  logic                    stale_q;
  logic      [       15:0] commit_slot_q;
  logic      [       15:0] commit_tag_q;
  record_t                 record_q        [ NUM_JSLOT];
  logic                    win_commit_q;

  // WRITE DECODE
  logic      [       31:0] wr_value;
  logic                    wr_ring;
  logic      [ENTRY_W-1:0] wr_entry;
  logic      [        2:0] wr_word;
  ring_ptr_t               ring_count;
  logic      [ENTRY_W-1:0] entry_distance;
  logic                    entry_owned;
  ring_ptr_t               tail_new;
  ring_ptr_t               tail_count_new;
  logic                    tail_write;
  logic                    tail_ok;
  logic                    ring_violation;
  logic                    win_commit;

  assign wr_ring = (wr_offset_i[OFFSET_W-1:7] == 2'b01);
  assign wr_entry = wr_offset_i[5+:ENTRY_W];
  assign wr_word = wr_offset_i[4:2];
  assign ring_count = tail_q - head_q;
  assign entry_distance = wr_entry - head_q[ENTRY_W-1:0];
  assign entry_owned = (RING_PTR_W'(entry_distance) < ring_count);
  assign tail_new = wr_data_i[RING_PTR_W-1:0];
  assign tail_count_new = tail_new - head_q;
  assign tail_write = wr_en_i && (wr_offset_i == OFS_RING_TAIL) && wr_strb_i[0];
  assign tail_ok = (tail_count_new <= RING_PTR_W'(RING_DEPTH)) && (tail_count_new >= ring_count);
  assign ring_violation = (tail_write && !tail_ok) || (wr_en_i && wr_ring && entry_owned);
  assign win_commit = wr_en_i && (wr_offset_i == OFS_WIN_COMMIT) && wr_strb_i[0] && wr_data_i[0];

  always_comb begin
    wr_value = '0;
    case (wr_offset_i)
      OFS_CTRL:      wr_value = 32'(enable_q);
      OFS_WIN_BASE:  wr_value = 32'(win_base_q);
      OFS_WIN_LIMIT: wr_value = 32'(win_limit_q);
      OFS_BANK0_LO:  wr_value = bank0_q[31:0];
      OFS_BANK0_HI:  wr_value = 32'(bank0_q[ADDR_W-1:32]);
      OFS_BANK1_LO:  wr_value = bank1_q[31:0];
      OFS_BANK1_HI:  wr_value = 32'(bank1_q[ADDR_W-1:32]);
      OFS_NUM_SUB:   wr_value = 32'(num_sub_q);
      OFS_SHARES:    wr_value = 32'(shares_q);
      OFS_THRESH1:   wr_value = 32'(thresh1_q);
      OFS_THRESH2:   wr_value = 32'(thresh2_q);
      OFS_THRESH3:   wr_value = 32'(thresh3_q);
      OFS_SIGMA2:    wr_value = 32'(sigma2_q);
      OFS_TARGET:    wr_value = 32'(target_q);
      default:       wr_value = ring_word(ring_q[wr_entry], wr_word);
    endcase
    wr_value = merge(wr_value, wr_data_i, wr_strb_i);
  end

  // WINDOW COMMIT
  // The commit leaves from a flop and the current window loads on it, so fetch and wr see the
  // pulse in the last cycle of the old window, as they did on the decoded write. The write
  // response is still pending in that cycle, so no write moves the shadow before it is loaded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_commit_q <= 1'b0;
    end else begin
      win_commit_q <= win_commit;
    end
  end

  assign win_commit_o = win_commit_q;

  // CONTROL AND CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      win_base_q      <= '0;
      win_limit_q     <= '0;
      win_cur_base_q  <= '0;
      win_cur_limit_q <= '0;
      bank0_q         <= '0;
      bank1_q         <= '0;
      num_sub_q       <= sub_t'(1);
      shares_q        <= 16'h0101;
      thresh1_q       <= '0;
      thresh2_q       <= '0;
      thresh3_q       <= '0;
      sigma2_q        <= '0;
      target_q        <= 24'h1;
    end else begin
      if (wr_en_i) begin
        case (wr_offset_i)
          OFS_CTRL:      enable_q <= wr_value[0];
          OFS_WIN_BASE:  win_base_q <= wr_value[PAGE_W-1:0];
          OFS_WIN_LIMIT: win_limit_q <= wr_value[PAGE_W-1:0];
          OFS_BANK0_LO:  bank0_q[31:0] <= wr_value;
          OFS_BANK0_HI:  bank0_q[ADDR_W-1:32] <= wr_value[ADDR_W-33:0];
          OFS_BANK1_LO:  bank1_q[31:0] <= wr_value;
          OFS_BANK1_HI:  bank1_q[ADDR_W-1:32] <= wr_value[ADDR_W-33:0];
          OFS_NUM_SUB:   num_sub_q <= wr_value[SUB_W-1:0];
          OFS_SHARES:    shares_q <= wr_value[15:0];
          OFS_THRESH1:   thresh1_q <= wr_value[THR_W-1:0];
          OFS_THRESH2:   thresh2_q <= wr_value[THR_W-1:0];
          OFS_THRESH3:   thresh3_q <= wr_value[THR_W-1:0];
          OFS_SIGMA2:    sigma2_q <= wr_value[23:0];
          OFS_TARGET:    target_q <= wr_value[23:0];
          default:       ;
        endcase
      end
      if (win_commit_q) begin
        win_cur_base_q  <= win_base_q;
        win_cur_limit_q <= win_limit_q;
      end
    end
  end

  assign cfg_o.enable      = enable_q;
  assign cfg_o.win_base    = win_cur_base_q;
  assign cfg_o.win_limit   = win_cur_limit_q;
  assign cfg_o.bank0       = bank0_q;
  assign cfg_o.bank1       = bank1_q;
  assign cfg_o.nsub        = num_sub_q;
  assign cfg_o.share_array = shares_q[7:0];
  assign cfg_o.share_exact = shares_q[15:8];
  assign cfg_o.thr1        = thresh1_q;
  assign cfg_o.thr2        = thresh2_q;
  assign cfg_o.thr3        = thresh3_q;
  assign cfg_o.sigma2_mant = sigma2_q[15:0];
  assign cfg_o.sigma2_exp  = sigma2_q[23:16];
  assign cfg_o.target_mant = target_q[15:0];
  assign cfg_o.target_exp  = target_q[23:16];

  // DESCRIPTOR RING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      // A flush moves head to the tail as it stood before this cycle, so entries added now are kept.
      if (ring_flush_i) begin
        head_q <= tail_q;
      end else if (ring_pop_i) begin
        head_q <= head_q + RING_PTR_W'(1);
      end
      if (tail_write && tail_ok) begin
        tail_q <= tail_new;
      end
    end
  end

  desc_t               ring_d                                        [RING_DEPTH];
  logic  [ENTRY_W-1:0] head_next;
  desc_t               ring_head_q;  // ring_q[head_q] in every cycle

  always_comb begin
    for (int entry = 0; entry < RING_DEPTH; entry++) begin
      ring_d[entry] = ring_q[entry];
    end
    if (wr_en_i && wr_ring && !entry_owned) begin
      ring_d[wr_entry] = ring_write(ring_q[wr_entry], wr_word, wr_value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < RING_DEPTH; entry++) begin
        ring_q[entry] <= '0;
      end
    end else begin
      ring_q <= ring_d;
    end
  end

  // The head entry leaves from a register, so that the scheduler's job table is not behind the
  // ring's read multiplexer. It loads the entry that head_q will point to, and the pop and the
  // flush from the scheduler only pick among three candidates at the end.
  assign head_next = head_q[ENTRY_W-1:0] + ENTRY_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q <= '0;
    end else if (ring_flush_i) begin
      ring_head_q <= ring_d[tail_q[ENTRY_W-1:0]];
    end else if (ring_pop_i) begin
      ring_head_q <= ring_d[head_next];
    end else begin
      ring_head_q <= ring_d[head_q[ENTRY_W-1:0]];
    end
  end

  assign ring_valid_o = (head_q != tail_q);
  assign ring_desc_o  = ring_head_q;

  // JOB SLOT RECORDS
  // The result of a subband is read from the results padded to every value of
  // sub_t and written by decode, so that neither select leaves the field.
  localparam int unsigned RESULT_PAD_BITS = 2 * (2 ** SUB_W);

  for (genvar slot = 0; slot < NUM_JSLOT; slot++) begin : g_record
    record_t                       record_d;
    logic                          res_hit;
    logic                          res_failed;
    logic                          end_hit;
    logic    [RESULT_PAD_BITS-1:0] results_pad;
    logic    [                1:0] result_old;

    assign res_hit     = res_valid_i && (res_i.jslot == jslot_t'(slot));
    assign res_failed  = (res_i.result == RES_SINGULAR) || (res_i.result == RES_STALE);
    assign end_hit     = job_end_valid_i && (job_end_i.jslot == jslot_t'(slot));
    assign results_pad = RESULT_PAD_BITS'(record_q[slot].results);
    assign result_old  = results_pad[2*res_i.sub+:2];

    always_comb begin
      record_d = record_q[slot];
      if (res_hit && (res_i.sub < sub_t'(NSUB_MAX))) begin
        if ((result_old == RES_NONE) && (res_i.result != RES_NONE)) begin
          record_d.count = record_q[slot].count + sub_t'(1);
        end
        for (int unsigned sub = 0; sub < NSUB_MAX; sub++) begin
          if (res_i.sub == sub_t'(sub)) begin
            record_d.results[2*sub+:2] = res_i.result;
          end
        end
        if (res_failed && (!record_q[slot].failed || (res_i.sub < record_q[slot].first_fail))) begin
          record_d.failed     = 1'b1;
          record_d.first_fail = res_i.sub;
        end
        if ((res_i.cause != CAUSE_NONE) && (record_q[slot].cause == CAUSE_NONE)) begin
          record_d.cause = res_i.cause;
        end
      end
      if (end_hit) begin
        record_d.state = job_end_i.flipped ? JOB_COMMITTED : JOB_STALE;
        if (!job_end_i.flipped) begin
          record_d.cause = job_end_i.cause;
        end
      end
      if (job_take_valid_i && (job_take_jslot_i == jslot_t'(slot))) begin
        record_d       = '0;
        record_d.state = JOB_RUNNING;
        record_d.tag   = job_take_tag_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_q[slot] <= '0;
      end else begin
        record_q[slot] <= record_d;
      end
    end
  end

  // STATUS, ERRORS AND COMMIT
  logic [4:0] error_events;
  logic [4:0] error_set;
  logic [4:0] error_clear;
  logic [4:0] error_kept;

  assign error_events = err_i;
  assign error_set = error_events | (5'(ring_violation) << 3);
  assign error_clear = (wr_en_i && (wr_offset_i == OFS_ERROR)) ? (wr_data_i[4:0] & {5{wr_strb_i[0]}}) : '0;
  assign error_kept = error_q & ~error_clear;

  assign irq_commit_o = job_end_valid_i && job_end_i.flipped;
  assign irq_stale_o = job_end_valid_i && !job_end_i.flipped;
  assign irq_error_o = |(error_set & ~error_kept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= '0;
      stale_q       <= 1'b0;
      commit_slot_q <= '0;
      commit_tag_q  <= '0;
    end else begin
      error_q <= error_kept | error_set;
      if (job_end_valid_i) begin
        stale_q <= !job_end_i.flipped;
        if (job_end_i.flipped) begin
          commit_slot_q <= job_end_i.slot_num;
          commit_tag_q  <= record_q[job_end_i.jslot].tag[15:0];
        end
      end
    end
  end

  // READ
  // Quiet is held low in the cycle of the pulse, because fetch and wr count the bursts issued
  // before the commit only from the next cycle.
  logic [6:0] status;

  assign status = {
    stale_q,
    quiet_i && !win_commit_q,
    bank_sel_i,
    commit_pending_i,
    sched_status_i.busy,
    sched_status_i.idle,
    sched_status_i.enabled
  };

  always_comb begin
    rd_data_o   = '0;
    rd_mapped_o = 1'b1;
    case (rd_offset_i)
      OFS_CTRL:         rd_data_o = 32'(enable_q);
      OFS_STATUS:       rd_data_o = 32'(status);
      OFS_ERROR:        rd_data_o = 32'(error_q);
      OFS_COMMIT:       rd_data_o = {commit_tag_q, commit_slot_q};
      OFS_WIN_BASE:     rd_data_o = 32'(win_base_q);
      OFS_WIN_LIMIT:    rd_data_o = 32'(win_limit_q);
      OFS_WIN_COMMIT:   rd_data_o = '0;
      OFS_BANK0_LO:     rd_data_o = bank0_q[31:0];
      OFS_BANK0_HI:     rd_data_o = 32'(bank0_q[ADDR_W-1:32]);
      OFS_BANK1_LO:     rd_data_o = bank1_q[31:0];
      OFS_BANK1_HI:     rd_data_o = 32'(bank1_q[ADDR_W-1:32]);
      OFS_NUM_SUB:      rd_data_o = 32'(num_sub_q);
      OFS_SHARES:       rd_data_o = 32'(shares_q);
      OFS_THRESH1:      rd_data_o = 32'(thresh1_q);
      OFS_THRESH2:      rd_data_o = 32'(thresh2_q);
      OFS_THRESH3:      rd_data_o = 32'(thresh3_q);
      OFS_SIGMA2:       rd_data_o = 32'(sigma2_q);
      OFS_TARGET:       rd_data_o = 32'(target_q);
      OFS_RING_HEAD:    rd_data_o = 32'(head_q);
      OFS_RING_TAIL:    rd_data_o = 32'(tail_q);
      OFS_WIN_CUR_BASE: rd_data_o = 32'(win_cur_base_q);
      OFS_WIN_CUR_LIM:  rd_data_o = 32'(win_cur_limit_q);
      default: begin
        if (rd_offset_i[OFFSET_W-1:7] == 2'b01) begin
          rd_data_o = ring_word(ring_q[rd_offset_i[5+:ENTRY_W]], rd_offset_i[4:2]);
        end else if ((rd_offset_i[OFFSET_W-1:7] == 2'b10) && (rd_offset_i[5:2] < 4'(JOB_WORDS))) begin
          rd_data_o = job_word(record_q[rd_offset_i[6]], rd_offset_i[4:2]);
        end else begin
          rd_mapped_o = 1'b0;
        end
      end
    endcase
  end

  always_comb begin
    wr_mapped_o = 1'b1;
    case (wr_offset_i)
      OFS_CTRL, OFS_STATUS, OFS_ERROR, OFS_COMMIT, OFS_WIN_BASE, OFS_WIN_LIMIT, OFS_WIN_COMMIT,
      OFS_BANK0_LO, OFS_BANK0_HI, OFS_BANK1_LO, OFS_BANK1_HI, OFS_NUM_SUB, OFS_SHARES,
      OFS_THRESH1, OFS_THRESH2, OFS_THRESH3, OFS_SIGMA2, OFS_TARGET, OFS_RING_HEAD,
      OFS_RING_TAIL, OFS_WIN_CUR_BASE, OFS_WIN_CUR_LIM:
      wr_mapped_o = 1'b1;
      default: begin
        wr_mapped_o = wr_ring || ((wr_offset_i[OFFSET_W-1:7] == 2'b10)
                                  && (wr_offset_i[5:2] < 4'(JOB_WORDS)));
      end
    endcase
  end

  // The carrier fields of the events are decoded by the parent.
  logic unused_car;
  assign unused_car = ^{res_i.car, job_end_i.car};

  // ASSERTIONS
  `BZF_ASSERT(a_commit_alone, win_commit_q |-> !wr_en_i)
  `BZF_ASSERT(a_ring_count_bound, ring_count <= RING_PTR_W'(RING_DEPTH))
  `BZF_ASSERT(a_pop_only_when_valid, ring_pop_i |-> ring_valid_o)
  `BZF_ASSERT(a_head_entry_copy, ring_head_q == ring_q[head_q[ENTRY_W-1:0]])
  `BZF_ASSERT(a_res_sub_in_range, res_valid_i |-> res_i.sub < sub_t'(NSUB_MAX))

endmodule
