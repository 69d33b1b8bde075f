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

  // The requests are registered, and the pick is registered again ahead of the record
  // register, so the context decode, the select and the field muxes take a cycle each. A source
  // stays masked while it is the held pick and for two cycles after its load, until its
  // context is freed or its slot counts the next subband in the registered requests.
  logic [SOURCES-1:0] rec_req_q;
  logic [SOURCES-1:0] loaded_q;  // source loaded in the last cycle
  logic [SOURCES-1:0] loaded_before_q;  // and in the cycle before
  logic [SOURCES-1:0] pick_onehot_q;
  logic [SOURCES-1:0] rec_open;

  assign rec_open = rec_req_q & ~pick_onehot_q & ~loaded_q & ~loaded_before_q;

  // ROUND ROBIN, as two priority trees: sources from the pointer up, then all of them
  logic [ SOURCES-1:0] upper_mask_q;  // sources from the round-robin pointer up
  logic [ SOURCES-1:0] upper_req;
  logic                upper_valid;
  logic [SOURCE_W-1:0] upper_src;
  logic                any_valid;
  logic [SOURCE_W-1:0] any_src;
  logic [SOURCE_W-1:0] rec_src;

  assign upper_req = rec_open & upper_mask_q;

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
    .cand_i (rec_open),
    .key_i  ('0),
    .valid_o(any_valid),
    .idx_o  (any_src)
  );

  assign rec_src = upper_valid ? upper_src : any_src;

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

  // PICK REGISTER
  logic   pick_valid_q;
  logic   pick_from_ctx_q;
  ctx_t   pick_ctx_q;
  car_t   pick_car_q;
  jslot_t pick_slot_q;
  logic   pick_take;
  logic   rec_load;
  logic   rec_valid_q;

  assign rec_load  = pick_valid_q && !rec_valid_q;
  assign pick_take = any_valid && (!pick_valid_q || rec_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_req_q       <= '0;
      loaded_q        <= '0;
      loaded_before_q <= '0;
      upper_mask_q    <= '1;
      pick_valid_q    <= 1'b0;
      pick_onehot_q   <= '0;
      pick_from_ctx_q <= 1'b0;
      pick_ctx_q      <= '0;
      pick_car_q      <= '0;
      pick_slot_q     <= '0;
    end else begin
      rec_req_q       <= rec_req;
      loaded_q        <= rec_load ? pick_onehot_q : '0;
      loaded_before_q <= loaded_q;
      if (pick_take) begin
        pick_valid_q <= 1'b1;
        for (int unsigned n = 0; n < SOURCES; n++) begin
          pick_onehot_q[n] <= (rec_src == SOURCE_W'(n));
        end
        pick_from_ctx_q <= rec_from_ctx;
        pick_ctx_q      <= rec_ctx;
        pick_car_q      <= rec_car;
        pick_slot_q     <= rec_slot;
        // The pointer is kept as a mask, so the select does not start with a compare.
        for (int unsigned n = 0; n < SOURCES; n++) begin
          upper_mask_q[n] <= (SOURCE_W'(n) > rec_src) || (rec_src == SOURCE_W'(SOURCES - 1));
        end
      end else if (rec_load) begin
        pick_valid_q  <= 1'b0;
        pick_onehot_q <= '0;
      end
    end
  end

  // RECORD REGISTER
  // The context is freed, or the slot's next subband counted, from this register a cycle
  // after the load.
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
      ctx_done_q  <= rec_load && pick_from_ctx_q;
      slot_done_q <= rec_load && !pick_from_ctx_q;
      if (rec_load) begin
        rec_valid_q       <= 1'b1;
        rec_q.sb.car      <= pick_car_q;
        rec_q.sb.jslot    <= pick_slot_q;
        rec_q.info.result <= RES_STALE;
        rec_q.info.cause  <= jobs_i[pick_car_q][pick_slot_q].cause;
        rec_q.info.e_out  <= '0;
        if (pick_from_ctx_q) begin
          rec_q.sb.ctx     <= pick_ctx_q;
          rec_q.sb.sub     <= sub_i[pick_ctx_q];
          rec_q.sb.age     <= age_i[pick_ctx_q];
          rec_q.info.path  <= path_i[pick_ctx_q];
          rec_q.info.terms <= terms_i[pick_ctx_q];
          rec_q.info.ratio <= ratio_i[pick_ctx_q];
        end else begin
          rec_q.sb.ctx     <= ctx_of(pick_car_q, '0);
          rec_q.sb.sub     <= next_sub_i[pick_car_q][pick_slot_q];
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
  logic [SOURCE_W-1:0] pick_src;

  always_comb begin
    pick_src = '0;
    for (int unsigned n = 0; n < SOURCES; n++) begin
      if (pick_onehot_q[n]) begin
        pick_src = SOURCE_W'(n);
      end
    end
  end

  `BZF_ASSERT_HANDSHAKE(a_rec, rec_valid_o, rec_ready_i, rec_o)
  `BZF_ASSERT(a_done_while_valid, (ctx_done_o || slot_done_o) |-> rec_valid_o)
  `BZF_ASSERT(a_ctx_done_stale, ctx_done_o |-> stale_i[rec_o.sb.ctx])
  `BZF_ASSERT(a_rec_src_range, pick_take |-> (32'(rec_src) < SOURCES))
  `BZF_ASSERT(a_pick_single, pick_valid_q |-> $onehot(pick_onehot_q))
  `BZF_ASSERT(a_load_requested, rec_load |-> rec_req[pick_src])
  `BZF_ASSERT_KNOWN(a_rec_valid_known, rec_valid_o)

endmodule
