// Stale records of the scheduler, from contexts and from subbands never fetched.
module bzf_sched_rec
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input job_table_t jobs_i,
  input logic [NUM_CTX-1:0] stale_i,  // context owes a stale record
  input jslot_t [NUM_CTX-1:0] jslot_i,
  input sub_t [NUM_CTX-1:0] sub_i,
  input age_t [NUM_CTX-1:0] age_i,
  input path_e [NUM_CTX-1:0] path_i,
  input logic [NUM_CTX-1:0][2:0] terms_i,
  input logic [NUM_CTX-1:0][RATIO_W-1:0] ratio_i,
  input sub_t [NUM_CAR-1:0][NUM_JSLOT-1:0] next_sub_i,
  output logic rec_valid_o,
  input logic rec_ready_i,
  output rec_req_t rec_o,
  output logic ctx_done_o,  // rec_o came from its context
  output logic slot_done_o  // rec_o took the slot's next subband
);

  `include "bzf_assert.svh"

  localparam int unsigned SLOTS = NUM_CAR * NUM_JSLOT;
  localparam int unsigned SOURCES = NUM_CTX + SLOTS;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned LOCAL_W = $clog2(CTX_PER_CAR);

  function automatic ctx_t ctx_of(car_t car, logic [LOCAL_W-1:0] local_idx);
    return {car[CTX_W-LOCAL_W-1:0], local_idx};
  endfunction

  // SOURCES, contexts first
  logic [SOURCES-1:0] rec_req;

  always_comb begin
    rec_req[NUM_CTX-1:0] = stale_i;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      for (int unsigned s = 0; s < NUM_JSLOT; s++) begin
        rec_req[NUM_CTX + c * NUM_JSLOT + s] = jobs_i[c][s].valid && jobs_i[c][s].aborted &&
                                               (next_sub_i[c][s] < jobs_i[c][s].nsub);
      end
    end
  end

  // ROUND ROBIN, as two priority trees: sources from the pointer up, then all of them
  logic [SOURCE_W-1:0] pointer_q;
  logic [ SOURCES-1:0] upper_req;
  logic                upper_valid;
  logic [SOURCE_W-1:0] upper_src;
  logic                any_valid;
  logic [SOURCE_W-1:0] any_src;
  logic [SOURCE_W-1:0] rec_src;
  logic                rec_pick;
  logic                rec_load;
  logic                rec_valid_q;

  always_comb begin
    for (int unsigned n = 0; n < SOURCES; n++) begin
      upper_req[n] = rec_req[n] && (SOURCE_W'(n) >= pointer_q);
    end
  end

  bzf_sched_select #(
      .N      (SOURCES),
      .KEY_W  (1),
      .WRAPPED(1'b0)
  ) u_upper_first (
    .cand_i (upper_req),
    .key_i  ('0),
    .valid_o(upper_valid),
    .idx_o  (upper_src)
  );

  bzf_sched_select #(
      .N      (SOURCES),
      .KEY_W  (1),
      .WRAPPED(1'b0)
  ) u_any_first (
    .cand_i (rec_req),
    .key_i  ('0),
    .valid_o(any_valid),
    .idx_o  (any_src)
  );

  assign rec_pick = any_valid;
  assign rec_src  = upper_valid ? upper_src : any_src;
  assign rec_load = !rec_valid_q && rec_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (rec_load) begin
      pointer_q <= (rec_src == SOURCE_W'(SOURCES - 1)) ? '0 : rec_src + SOURCE_W'(1);
    end
  end

  logic   rec_from_ctx;
  ctx_t   rec_ctx;
  car_t   rec_car;
  jslot_t rec_slot;

  always_comb begin
    rec_from_ctx = (int'(rec_src) < NUM_CTX);
    rec_ctx      = ctx_t'(rec_src);
    // Slot sources follow the contexts, and NUM_CTX is a multiple of SLOTS.
    rec_car      = car_t'(rec_src[SLOT_IDX_W-1:1]);
    rec_slot     = rec_src[0];
    if (rec_from_ctx) begin
      rec_car  = ctx_car(rec_ctx);
      rec_slot = jslot_i[rec_ctx];
    end
  end

  // RECORD REGISTER
  // The context is freed, or the slot's next subband counted, from this register a cycle
  // after the load. The valid blocks a second load of the same source until then.
  rec_req_t rec_q;
  logic     ctx_done_q;
  logic     slot_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
      ctx_done_q  <= 1'b0;
      slot_done_q <= 1'b0;
    end else begin
      ctx_done_q  <= rec_load && rec_from_ctx;
      slot_done_q <= rec_load && !rec_from_ctx;
      if (rec_load) begin
        rec_valid_q       <= 1'b1;
        rec_q.sb.car      <= rec_car;
        rec_q.sb.jslot    <= rec_slot;
        rec_q.info.result <= RES_STALE;
        rec_q.info.cause  <= jobs_i[rec_car][rec_slot].cause;
        rec_q.info.e_out  <= '0;
        if (rec_from_ctx) begin
          rec_q.sb.ctx     <= rec_ctx;
          rec_q.sb.sub     <= sub_i[rec_ctx];
          rec_q.sb.age     <= age_i[rec_ctx];
          rec_q.info.path  <= path_i[rec_ctx];
          rec_q.info.terms <= terms_i[rec_ctx];
          rec_q.info.ratio <= ratio_i[rec_ctx];
        end else begin
          rec_q.sb.ctx     <= ctx_of(rec_car, '0);
          rec_q.sb.sub     <= next_sub_i[rec_car][rec_slot];
          rec_q.sb.age     <= '0;
          rec_q.info.path  <= PATH_SERIES;
          rec_q.info.terms <= '0;
          rec_q.info.ratio <= '0;
        end
      end else if (rec_ready_i) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o       = rec_q;
  assign ctx_done_o  = ctx_done_q;
  assign slot_done_o = slot_done_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_rec, rec_valid_o, rec_ready_i, rec_o)
  `BZF_ASSERT(a_done_while_valid, (ctx_done_o || slot_done_o) |-> rec_valid_o)
  `BZF_ASSERT(a_ctx_done_stale, ctx_done_o |-> stale_i[rec_o.sb.ctx])
  `BZF_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o)

endmodule
