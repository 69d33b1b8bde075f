// Fill requests of the scheduler, oldest job first and round robin between carriers.
module bzf_sched_fill
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  job_table_t                              jobs_i,
  input  logic       [NUM_CTX-1:0]                ctx_free_i,    // free and owing no return
  input  sub_t       [NUM_CAR-1:0][NUM_JSLOT-1:0] next_sub_i,
  output logic                                    fill_valid_o,
  input  logic                                    fill_ready_i,
  output fill_req_t                               fill_o,
  output logic                                    fill_taken_o   // fill_o was loaded last cycle
);

  `include "bzf_assert.svh"

  localparam int unsigned LOCAL_W = $clog2(CTX_PER_CAR);

  function automatic ctx_t ctx_of(car_t car, logic [LOCAL_W-1:0] local_idx);
    return {car[CTX_W-LOCAL_W-1:0], local_idx};
  endfunction

  function automatic logic slot_unfetched(logic valid, logic aborted, sub_t nsub, sub_t next_sub);
    return valid && !aborted && (next_sub < nsub);
  endfunction

  // REQUEST PER CARRIER, a cycle old
  logic   [NUM_CAR-1:0] fill_req;
  jslot_t [NUM_CAR-1:0] fill_slot;
  ctx_t   [NUM_CAR-1:0] fill_ctx;
  sub_t   [NUM_CAR-1:0] fill_sub;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      automatic logic older = jobs_i[c][1].running ? 1'b1 : 1'b0;
      automatic
      logic
      older_wants = slot_unfetched(
          jobs_i[c][older].valid,
          jobs_i[c][older].aborted,
          jobs_i[c][older].nsub,
          next_sub_i[c][older]
      );
      automatic
      logic
      newer_wants = slot_unfetched(
          jobs_i[c][!older].valid,
          jobs_i[c][!older].aborted,
          jobs_i[c][!older].nsub,
          next_sub_i[c][!older]
      );
      automatic logic free_found = 1'b0;
      fill_ctx[c] = ctx_of(car_t'(c), '0);
      for (int unsigned k = CTX_PER_CAR; k > 0; k--) begin
        if (ctx_free_i[ctx_of(car_t'(c), LOCAL_W'(k-1))]) begin
          free_found  = 1'b1;
          fill_ctx[c] = ctx_of(car_t'(c), LOCAL_W'(k - 1));
        end
      end
      fill_slot[c] = older_wants ? older : !older;
      fill_sub[c]  = next_sub_i[c][fill_slot[c]];
      fill_req[c]  = free_found && (older_wants || newer_wants);
    end
  end

  logic   [NUM_CAR-1:0] fill_req_q;
  jslot_t [NUM_CAR-1:0] fill_slot_q;
  ctx_t   [NUM_CAR-1:0] fill_ctx_q;
  sub_t   [NUM_CAR-1:0] fill_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_req_q  <= '0;
      fill_slot_q <= '0;
      fill_ctx_q  <= '0;
      fill_sub_q  <= '0;
    end else begin
      fill_req_q  <= fill_req;
      fill_slot_q <= fill_slot;
      fill_ctx_q  <= fill_ctx;
      fill_sub_q  <= fill_sub;
    end
  end

  // ARBITER
  // A request is dropped in the cycle its job is aborted, as it would have been unregistered.
  logic [NUM_CAR-1:0] arb_req;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      arb_req[c] = fill_req_q[c] && !jobs_i[c][fill_slot_q[c]].aborted;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used, not the one-hot grant.
  logic [NUM_CAR-1:0] fill_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  car_t               fill_car;
  logic               fill_pick;
  logic               fill_load;

  bzf_rr_arb #(
      .N(NUM_CAR)
  ) u_fill_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (arb_req),
    .accept_i   (fill_load),
    .gnt_o      (fill_gnt),
    .gnt_idx_o  (fill_car),
    .gnt_valid_o(fill_pick)
  );

  // HANDSHAKE REGISTER
  // The context table takes the new fill from this register a cycle after the load, and the
  // requests see it a cycle after that. Loads wait for both, so that the same context or
  // subband is never picked twice.
  logic      fill_valid_q;
  fill_req_t fill_q;
  logic      fill_taken_q;
  logic      fill_settle_q;

  assign fill_load = !fill_valid_q && !fill_taken_q && !fill_settle_q && fill_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q  <= 1'b0;
      fill_q        <= '0;
      fill_taken_q  <= 1'b0;
      fill_settle_q <= 1'b0;
    end else begin
      fill_taken_q  <= fill_load;
      fill_settle_q <= fill_taken_q;
      if (fill_load) begin
        fill_valid_q <= 1'b1;
        fill_q.ctx   <= fill_ctx_q[fill_car];
        fill_q.car   <= fill_car;
        fill_q.jslot <= fill_slot_q[fill_car];
        fill_q.sub   <= fill_sub_q[fill_car];
      end else if (fill_ready_i) begin
        fill_valid_q <= 1'b0;
      end
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_o       = fill_q;
  assign fill_taken_o = fill_taken_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_fill, fill_valid_o, fill_ready_i, fill_o)
  `BZF_ASSERT(a_fill_own_context, fill_valid_o |-> (ctx_car(fill_o.ctx) == fill_o.car))
  `BZF_ASSERT(a_fill_free_context, fill_load |-> ctx_free_i[fill_ctx_q[fill_car]])
  `BZF_ASSERT(a_fill_unfetched,
              fill_load |-> (fill_sub_q[fill_car] < jobs_i[fill_car][fill_slot_q[fill_car]].nsub))
  `BZF_ASSERT(a_taken_while_valid, fill_taken_o |-> fill_valid_o)
  `BZF_ASSERT_KNOWN(a_fill_valid_known, fill_valid_o)

endmodule
