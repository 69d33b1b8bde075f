// Per-job record and response counts, bank flip at the slot strobe and job end events.
module bzf_wr_commit
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned OUT_W = 5  // outstanding writes per job slot
) (
  input logic              clk_i,
  input logic              rst_ni,
  input job_table_t        jobs_i,
  input logic       [31:0] time_i,
  input logic              slot_strobe_i,
  input logic       [15:0] slot_num_i,

  input logic   rec_done_i,   // record issued or dropped
  input car_t   rec_car_i,
  input jslot_t rec_jslot_i,
  input logic   aw_load_i,    // write committed to the AW channel
  input car_t   aw_car_i,
  input jslot_t aw_jslot_i,
  input logic   b_done_i,
  input car_t   b_car_i,
  input jslot_t b_jslot_i,
  input logic   b_err_i,

  output logic     [NUM_CAR-1:0] bank_sel_o,
  output logic     [NUM_CAR-1:0] commit_pending_o,
  output logic     [NUM_CAR-1:0] job_end_valid_o,
  output job_end_t [NUM_CAR-1:0] job_end_o
);

  `include "bzf_assert.svh"

  sub_t     [NUM_CAR-1:0][NUM_JSLOT-1:0]            rec_cnt_q;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0][OUT_W-1:0] out_cnt_q;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            err_seen_q;
  logic     [NUM_CAR-1:0]                           bank_sel_q;
  logic     [NUM_CAR-1:0]                           end_valid_q;
  job_end_t [NUM_CAR-1:0]                           end_q;

  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            drained;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            finished;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            live;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0][     31:0] slack;  // deadline - TIME, signed
  logic     [NUM_CAR-1:0]                           flip;
  logic     [NUM_CAR-1:0]                           stale_end;
  jslot_t   [NUM_CAR-1:0]                           end_jslot;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            clear;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            out_add;
  logic     [NUM_CAR-1:0][NUM_JSLOT-1:0]            out_sub;

  // JOB STATE
  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned j = 0; j < NUM_JSLOT; j++) begin
        drained[c][j]  = jobs_i[c][j].valid && (jobs_i[c][j].nsub != '0) &&
                         (rec_cnt_q[c][j] == jobs_i[c][j].nsub) && (out_cnt_q[c][j] == '0);
        finished[c][j] = drained[c][j] && jobs_i[c][j].running && !jobs_i[c][j].aborted &&
                         !err_seen_q[c][j];
        slack[c][j] = jobs_i[c][j].deadline - time_i;
        live[c][j] = !slack[c][j][31] && (slack[c][j] != '0);
      end
    end
  end

  // every record of the ending job is done and every write of it has its response
  logic [NUM_CAR-1:0] job_responded;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      job_responded[c] = (out_cnt_q[c][end_jslot[c]] == '0) &&
                         (rec_cnt_q[c][end_jslot[c]] == jobs_i[c][end_jslot[c]].nsub);
    end
  end

  // FLIP AND END SELECTION
  // A flip owns the carrier's end event in its cycle. An aborted job of the same carrier
  // then ends one cycle later, which nothing downstream depends on.
  always_comb begin
    flip      = '0;
    stale_end = '0;
    end_jslot = '0;
    clear     = '0;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int j = NUM_JSLOT - 1; j >= 0; j--) begin
        if (drained[c][j] && jobs_i[c][j].aborted) begin
          stale_end[c] = 1'b1;
          end_jslot[c] = jslot_t'(j);
        end
      end
      for (int j = NUM_JSLOT - 1; j >= 0; j--) begin
        if (slot_strobe_i && finished[c][j] && live[c][j]) begin
          flip[c]      = 1'b1;
          end_jslot[c] = jslot_t'(j);
        end
      end
      if (flip[c] || stale_end[c]) begin
        clear[c][end_jslot[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_sel_q  <= '0;
      end_valid_q <= '0;
      end_q       <= '0;
    end else begin
      bank_sel_q  <= bank_sel_q ^ flip;
      end_valid_q <= flip | stale_end;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        end_q[c].car      <= car_t'(c);
        end_q[c].jslot    <= end_jslot[c];
        end_q[c].flipped  <= flip[c];
        end_q[c].cause    <= flip[c] ? CAUSE_NONE : jobs_i[c][end_jslot[c]].cause;
        end_q[c].slot_num <= flip[c] ? slot_num_i : '0;
      end
    end
  end

  // RECORD AND RESPONSE COUNTS
  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned j = 0; j < NUM_JSLOT; j++) begin
        out_add[c][j] = aw_load_i && (aw_car_i == car_t'(c)) && (aw_jslot_i == jslot_t'(j));
        out_sub[c][j] = b_done_i && (b_car_i == car_t'(c)) && (b_jslot_i == jslot_t'(j));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_cnt_q  <= '0;
      out_cnt_q  <= '0;
      err_seen_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        for (int unsigned j = 0; j < NUM_JSLOT; j++) begin
          out_cnt_q[c][j] <= out_cnt_q[c][j] + OUT_W'(out_add[c][j]) - OUT_W'(out_sub[c][j]);

          if (clear[c][j] || !jobs_i[c][j].valid) begin
            rec_cnt_q[c][j]  <= '0;
            err_seen_q[c][j] <= 1'b0;
          end else begin
            if (rec_done_i && (rec_car_i == car_t'(c)) && (rec_jslot_i == jslot_t'(j))) begin
              rec_cnt_q[c][j] <= rec_cnt_q[c][j] + sub_t'(1);
            end
            if (out_sub[c][j] && b_err_i) begin
              err_seen_q[c][j] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      commit_pending_o[c] = |finished[c];
    end
  end

  assign bank_sel_o      = bank_sel_q;
  assign job_end_valid_o = end_valid_q;
  assign job_end_o       = end_q;

  // CHECKS
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_check
    `BZF_ASSERT(a_flip_after_strobe,
                (bank_sel_q[c] != $past(bank_sel_q[c])) |-> $past(slot_strobe_i))
    `BZF_ASSERT(a_flip_after_responses,
                (bank_sel_q[c] != $past(bank_sel_q[c])) |-> $past(job_responded[c]))
    `BZF_ASSERT(a_flip_reported,
                (bank_sel_q[c] != $past(bank_sel_q[c])) |-> (end_valid_q[c] && end_q[c].flipped))
    `BZF_ASSERT(a_flip_drained, flip[c] |-> (out_cnt_q[c][end_jslot[c]] == '0))
    `BZF_ASSERT(a_flip_not_aborted, flip[c] |-> !jobs_i[c][end_jslot[c]].aborted)
    `BZF_ASSERT(a_flip_before_deadline, flip[c] |-> live[c][end_jslot[c]])
    for (genvar j = 0; j < NUM_JSLOT; j++) begin : g_slot
      `BZF_ASSERT(a_out_no_underflow, out_sub[c][j] |-> (out_cnt_q[c][j] != '0))
      `BZF_ASSERT(a_out_no_overflow, out_add[c][j] |-> (out_cnt_q[c][j] != '1))
      `BZF_ASSERT(a_rec_bounded, rec_cnt_q[c][j] <= sub_t'(NSUB_MAX))
    end
  end
  `BZF_ASSERT_KNOWN(a_bank_sel_known, bank_sel_q)

  // FORMAL FORMS
  // Each property again as one clocked expression, with the history it needs held in
  // registers that exist only in the formal build.
`ifdef FORMAL
  logic               formal_past_q;
  logic               formal_strobe_q;
  logic [NUM_CAR-1:0] formal_sel_q;
  logic [NUM_CAR-1:0] formal_responded_q;
  logic [NUM_CAR-1:0] formal_flip_ok;
  logic [NUM_CAR-1:0] formal_flip_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_past_q      <= 1'b0;
      formal_strobe_q    <= 1'b0;
      formal_sel_q       <= '0;
      formal_responded_q <= '0;
    end else begin
      formal_past_q      <= 1'b1;
      formal_strobe_q    <= slot_strobe_i;
      formal_sel_q       <= bank_sel_q;
      formal_responded_q <= job_responded;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      formal_flip_end[c] = end_valid_q[c] && end_q[c].flipped;
      formal_flip_ok[c] = !flip[c] ||
                          (slot_strobe_i && (out_cnt_q[c][end_jslot[c]] == '0) &&
                           (rec_cnt_q[c][end_jslot[c]] == jobs_i[c][end_jslot[c]].nsub) &&
                           !jobs_i[c][end_jslot[c]].aborted &&
                           live[c][end_jslot[c]]);
    end
  end

  f_flip_after_strobe :
  assert property (@(posedge clk_i)
    !rst_ni || !formal_past_q || (bank_sel_q == formal_sel_q) || formal_strobe_q);
  f_flip_reported :
  assert property (@(posedge clk_i)
    !rst_ni || !formal_past_q ||
    ((bank_sel_q ^ formal_sel_q) == formal_flip_end));
  f_flip_after_responses :
  assert property (@(posedge clk_i)
    !rst_ni || !formal_past_q ||
    (((bank_sel_q ^ formal_sel_q) & ~({NUM_CAR{formal_strobe_q}} & formal_responded_q)) == '0));
  f_flip_conditions :
  assert property (@(posedge clk_i) !rst_ni || (&formal_flip_ok));
`endif

endmodule
