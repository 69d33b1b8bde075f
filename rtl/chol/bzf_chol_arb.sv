// Arbitration of the exact path between its two slots, the MAC and the unit ports.
module bzf_chol_arb
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned LANES = 8,
  parameter int unsigned W_W = 48,
  parameter int unsigned L_W = 32,
  localparam int unsigned SLOTS = 2,
  localparam int unsigned IDX_W = LAYER_W,
  localparam int unsigned INFO_W = 3 + 2 * IDX_W
) (
  input logic clk_i,
  input logic rst_ni,

  // subband intake and report
  input  logic c_valid_i,
  output logic c_ready_o,
  input  sb_t  c_sb_i,
  output logic done_valid_o,
  output sb_t  done_o,
  output logic done_singular_o,

  // aux area
  output logic     aux_req_o,
  output aux_req_t aux_o,
  input  logic     aux_gnt_i,
  input  logic     aux_rvalid_i,
  input  krow_t    aux_rdata_i,

  // reciprocal unit
  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  // slot subband
  output logic [SLOTS-1:0] slot_start_o,
  output sb_t              slot_start_sb_o,
  input  logic [SLOTS-1:0] slot_idle_i,
  input  logic [SLOTS-1:0] slot_done_req_i,
  output logic [SLOTS-1:0] slot_done_ack_o,
  input  sb_t  [SLOTS-1:0] slot_sb_i,
  input  logic [SLOTS-1:0] slot_singular_i,

  // slot aux and reciprocal requests
  input  logic      [SLOTS-1:0]            slot_aux_req_i,
  input  logic      [SLOTS-1:0]            slot_aux_we_i,
  input  logic      [SLOTS-1:0][IDX_W-1:0] slot_aux_word_i,
  input  krow_t     [SLOTS-1:0]            slot_aux_data_i,
  output logic      [SLOTS-1:0]            slot_aux_gnt_o,
  output logic      [SLOTS-1:0]            slot_aux_rvalid_o,
  output krow_t                            slot_aux_rdata_o,
  input  logic      [SLOTS-1:0]            slot_rcp_valid_i,
  input  rcp_req_t  [SLOTS-1:0]            slot_rcp_i,
  output logic      [SLOTS-1:0]            slot_rcp_ready_o,
  output logic      [SLOTS-1:0]            slot_rcp_resp_valid_o,
  output rcp_resp_t                        slot_rcp_resp_o,

  // slot MAC issue
  input  logic        [SLOTS-1:0]                     slot_issue_req_i,
  output logic        [SLOTS-1:0]                     slot_issue_gnt_o,
  input  logic        [SLOTS-1:0]                     slot_issue_first_i,
  input  logic        [SLOTS-1:0]                     slot_issue_last_i,
  input  logic        [SLOTS-1:0]                     slot_issue_inverse_i,
  input  logic        [SLOTS-1:0]                     slot_issue_partial_i,
  input  logic        [SLOTS-1:0][IDX_W-1:0]          slot_issue_row_i,
  input  logic        [SLOTS-1:0][IDX_W-1:0]          slot_issue_col_i,
  input  logic signed [SLOTS-1:0][LANES-1:0][W_W-1:0] slot_lane_a_re_i,
  input  logic signed [SLOTS-1:0][LANES-1:0][W_W-1:0] slot_lane_a_im_i,
  input  logic signed [SLOTS-1:0][LANES-1:0][L_W-1:0] slot_lane_b_re_i,
  input  logic signed [SLOTS-1:0][LANES-1:0][L_W-1:0] slot_lane_b_im_i,

  // MAC
  output logic                              mac_valid_o,
  output logic                              mac_first_o,
  output logic                              mac_last_o,
  output logic        [INFO_W-1:0]          mac_info_o,
  output logic signed [ LANES-1:0][W_W-1:0] mac_a_re_o,
  output logic signed [ LANES-1:0][W_W-1:0] mac_a_im_o,
  output logic signed [ LANES-1:0][L_W-1:0] mac_b_re_o,
  output logic signed [ LANES-1:0][L_W-1:0] mac_b_im_o,

  // writeback strobes, for the slot wb_slot_i
  input  logic             wb_slot_i,
  input  logic             wb_done_i,
  input  logic             wb_pivot_valid_i,
  input  logic             wb_partial_valid_i,
  input  logic             wb_we_i,
  input  logic             wb_saturated_i,
  output logic [SLOTS-1:0] slot_wb_done_o,
  output logic [SLOTS-1:0] slot_pivot_valid_o,
  output logic [SLOTS-1:0] slot_partial_valid_o,
  output logic [SLOTS-1:0] slot_we_o,
  output logic [SLOTS-1:0] slot_saturated_o
);

  `include "bzf_assert.svh"

  // Every slot output is captured in a flop before any logic here, and every
  // slot input leaves a flop, so a slot learns of a grant a cycle after the
  // arbitration saw its request. The reciprocal request is the exception: it
  // leaves the slot from flops and reaches the port through the select.

  // SUBBAND INTAKE AND AGE
  // older_q names the slot whose subband was accepted first. It has priority
  // on the MAC, the aux port, the reciprocal port and the report.
  logic                  older_q;
  logic [SLOTS-1:0]      idle_q;
  logic [SLOTS-1:0][1:0] reserved_q;  // started, idle_q still shows idle
  logic [SLOTS-1:0]      free;
  logic                  start_slot;
  logic                  accept;

  // A slot is free in the cycle its acknowledge goes out, because it is idle
  // when a start loaded in that cycle reaches it.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      free[s] = (idle_q[s] || slot_done_ack_o[s]) && (reserved_q[s] == '0);
    end
  end

  assign c_ready_o  = rst_ni && (free != '0);
  assign start_slot = !free[0];
  assign accept     = c_valid_i && c_ready_o;

  logic             done_take;
  logic             done_slot;
  logic [SLOTS-1:0] done_req_q;
  sb_t  [SLOTS-1:0] sb_q;  // slot subbands, also for the aux port
  logic [SLOTS-1:0] singular_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q         <= 1'b0;
      idle_q          <= '0;
      reserved_q      <= '0;
      slot_start_o    <= '0;
      slot_start_sb_o <= '0;
    end else begin
      idle_q <= slot_idle_i;
      for (int s = 0; s < SLOTS; s++) begin
        reserved_q[s]   <= {reserved_q[s][0], accept && (start_slot == 1'(s))};
        slot_start_o[s] <= accept && (start_slot == 1'(s));
      end
      slot_start_sb_o <= c_sb_i;
      if (accept && free[!start_slot]) begin
        older_q <= start_slot;
      end else if (done_take) begin
        older_q <= !done_slot;
      end
    end
  end

  // AUX REQUESTS
  // A read is offered to the port from the register that captured it, and
  // the slot is granted a cycle after the port grant. The slot holds its
  // request until then, and the next two captures still show the granted
  // request, so they are not offered again.
  // A slot reads A' as words 0 to K-1 in order, one a grant. Once the port
  // has granted a slot's first read, the following reads are offered from a
  // counter here, and the captured reads of the slot are ignored until its
  // request falls.
  // Writes are granted to the slot as soon as they are captured, and wait in
  // a queue of three for the port. A slot that was granted a write of column
  // w < K-1 asks for column w+1 in the next cycle, so that grant is given
  // ahead where the queue will have room, and the request is queued from the
  // capture that follows. A subband is reported only once its writes have
  // left the queue.
  localparam int unsigned AUX_W = 1 + IDX_W + $bits(krow_t);
  localparam int unsigned WRITE_W = IDX_W + $bits(krow_t);
  localparam int unsigned WRITE_DEPTH = 3;

  logic [SLOTS-1:0]              aux_req_q;
  logic [SLOTS-1:0][  AUX_W-1:0] aux_stage_q;
  logic [SLOTS-1:0][        1:0] aux_mask_q;
  logic [SLOTS-1:0]              burst_q;
  logic [SLOTS-1:0][  IDX_W-1:0] burst_word_q;
  logic [SLOTS-1:0]              reading_q;  // a load is under way, its captures are stale
  logic [SLOTS-1:0]              grant_write_q;  // the slot's grant is for a write
  logic [SLOTS-1:0][  IDX_W-1:0] grant_word_q;
  logic [SLOTS-1:0]              ahead_gnt_q;  // the slot's grant was given ahead
  logic [SLOTS-1:0]              ahead_taken_q;  // the capture holds a write granted ahead
  logic [SLOTS-1:0]              fresh_write;
  logic [SLOTS-1:0]              write_push;
  logic [SLOTS-1:0]              write_room;
  logic [SLOTS-1:0]              write_valid;
  logic [SLOTS-1:0][WRITE_W-1:0] write_head;
  logic [SLOTS-1:0][        1:0] write_count;
  logic [SLOTS-1:0]              write_pop;
  logic [SLOTS-1:0]              grant_ahead;
  logic [SLOTS-1:0]              aux_clear;
  logic [SLOTS-1:0][  AUX_W-1:0] aux_offer;
  logic [SLOTS-1:0]              aux_avail;
  logic                          aux_lock_q;
  logic                          aux_lock_slot_q;
  logic                          aux_slot;
  logic                          aux_fire;
  logic                          read_slot_q;

  for (genvar s = 0; s < SLOTS; s++) begin : g_write
    bzf_fifo #(
        .WIDTH(WRITE_W),
        .DEPTH(WRITE_DEPTH)
    ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_push[s]),
      .in_ready_o (write_room[s]),
      .in_data_i  (aux_stage_q[s][WRITE_W-1:0]),
      .out_valid_o(write_valid[s]),
      .out_ready_i(write_pop[s]),
      .out_data_o (write_head[s]),
      .count_o    (write_count[s])
    );

    assign fresh_write[s] = aux_req_q[s] && aux_stage_q[s][AUX_W-1] && !aux_mask_q[s][0] &&
                            !ahead_taken_q[s];
    assign write_push[s] = ahead_taken_q[s] || (fresh_write[s] && write_room[s]);
    // The write granted in this cycle, if granted ahead, is queued in the next.
    assign grant_ahead[s] = slot_aux_gnt_o[s] && grant_write_q[s] &&
                            (grant_word_q[s] != IDX_W'(NUM_LAYER - 1)) &&
                            (3'(write_count[s]) + 3'(write_push[s]) - 3'(write_pop[s]) +
                             3'(ahead_gnt_q[s]) <= 3'(WRITE_DEPTH - 1));
    assign aux_clear[s] = !write_valid[s] && !ahead_taken_q[s];
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      if (write_valid[s]) begin
        aux_offer[s] = {1'b1, write_head[s]};
        aux_avail[s] = 1'b1;
      end else if (burst_q[s]) begin
        aux_offer[s] = {1'b0, burst_word_q[s], krow_t'('0)};
        aux_avail[s] = 1'b1;
      end else begin
        aux_offer[s] = aux_stage_q[s];
        aux_avail[s] = aux_req_q[s] && !aux_stage_q[s][AUX_W-1] && !aux_mask_q[s][0] &&
                       !reading_q[s];
      end
    end
  end

  assign aux_slot  = aux_lock_q ? aux_lock_slot_q : (aux_avail[older_q] ? older_q : !older_q);
  assign aux_req_o = aux_avail[aux_slot];
  assign aux_fire  = aux_req_o && aux_gnt_i;

  always_comb begin
    aux_o = '0;
    {aux_o.we, aux_o.word, aux_o.data} = aux_offer[aux_slot];
    aux_o.car = sb_q[aux_slot].car;
    aux_o.ctx = sb_q[aux_slot].ctx;
    write_pop = '0;
    write_pop[aux_slot] = aux_fire && aux_o.we;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_req_q         <= '0;
      aux_mask_q        <= '0;
      burst_q           <= '0;
      burst_word_q      <= '0;
      reading_q         <= '0;
      grant_write_q     <= '0;
      grant_word_q      <= '0;
      ahead_gnt_q       <= '0;
      ahead_taken_q     <= '0;
      aux_lock_q        <= 1'b0;
      aux_lock_slot_q   <= 1'b0;
      read_slot_q       <= 1'b0;
      slot_aux_gnt_o    <= '0;
      slot_aux_rvalid_o <= '0;
    end else begin
      aux_req_q       <= slot_aux_req_i;
      aux_lock_q      <= aux_req_o && !aux_gnt_i;
      aux_lock_slot_q <= aux_slot;
      if (aux_fire && !aux_o.we) begin
        read_slot_q <= aux_slot;
      end
      for (int s = 0; s < SLOTS; s++) begin
        // reads
        if (aux_fire && aux_slot == 1'(s) && !aux_o.we) begin
          burst_q[s]      <= (aux_o.word != IDX_W'(NUM_LAYER - 1));
          burst_word_q[s] <= aux_o.word + IDX_W'(1);
          reading_q[s]    <= 1'b1;
        end else if (!aux_req_q[s] && !burst_q[s]) begin
          reading_q[s] <= 1'b0;
        end

        // writes
        ahead_gnt_q[s]   <= grant_ahead[s];
        ahead_taken_q[s] <= ahead_gnt_q[s];
        if (grant_ahead[s]) begin
          grant_word_q[s] <= grant_word_q[s] + IDX_W'(1);
        end else if (fresh_write[s]) begin
          grant_word_q[s] <= aux_stage_q[s][WRITE_W-1-:IDX_W];
        end

        // grants
        if (aux_fire && aux_slot == 1'(s) && !aux_o.we) begin
          slot_aux_gnt_o[s] <= 1'b1;
          grant_write_q[s]  <= 1'b0;
          aux_mask_q[s]     <= 2'b11;
        end else if (grant_ahead[s] || (fresh_write[s] && write_room[s])) begin
          slot_aux_gnt_o[s] <= 1'b1;
          grant_write_q[s]  <= 1'b1;
          aux_mask_q[s]     <= fresh_write[s] ? 2'b11 : aux_mask_q[s] >> 1;
        end else begin
          slot_aux_gnt_o[s] <= 1'b0;
          aux_mask_q[s]     <= aux_mask_q[s] >> 1;
        end
        slot_aux_rvalid_o[s] <= aux_rvalid_i && (read_slot_q == 1'(s));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      aux_stage_q[s] <= {slot_aux_we_i[s], slot_aux_word_i[s], slot_aux_data_i[s]};
    end
    slot_aux_rdata_o <= aux_rdata_i;
  end

  // RECIPROCAL REQUESTS
  // The pivot unit of a slot holds its request in flops, so the request goes
  // to the port through the select alone. The slot is made ready a cycle
  // after the port took its request, and the request is not offered again
  // until the slot has dropped it.
  logic [SLOTS-1:0] rcp_sent_q;
  logic [SLOTS-1:0] rcp_avail;
  logic             rcp_lock_q;
  logic             rcp_lock_slot_q;
  logic             rcp_slot;
  logic             rcp_fire;

  assign rcp_avail   = slot_rcp_valid_i & ~rcp_sent_q;
  assign rcp_slot    = rcp_lock_q ? rcp_lock_slot_q : (rcp_avail[older_q] ? older_q : !older_q);
  assign rcp_valid_o = rcp_avail[rcp_slot];
  assign rcp_fire    = rcp_valid_o && rcp_ready_i;

  always_comb begin
    rcp_o     = slot_rcp_i[rcp_slot];
    rcp_o.tag = tag_t'(rcp_slot);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcp_sent_q            <= '0;
      rcp_lock_q            <= 1'b0;
      rcp_lock_slot_q       <= 1'b0;
      slot_rcp_ready_o      <= '0;
      slot_rcp_resp_valid_o <= '0;
    end else begin
      rcp_lock_q      <= rcp_valid_o && !rcp_ready_i;
      rcp_lock_slot_q <= rcp_slot;
      for (int s = 0; s < SLOTS; s++) begin
        if (!slot_rcp_valid_i[s]) begin
          rcp_sent_q[s] <= 1'b0;
        end else if (rcp_fire && rcp_slot == 1'(s)) begin
          rcp_sent_q[s] <= 1'b1;
        end
        slot_rcp_ready_o[s]      <= rcp_fire && (rcp_slot == 1'(s));
        slot_rcp_resp_valid_o[s] <= rcp_resp_valid_i && (rcp_resp_i.tag[0] == 1'(s));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_rcp_resp_o <= rcp_resp_i;
  end

  // MAC ISSUE
  // A dot product longer than one chunk must reach the MAC on consecutive
  // cycles. Its first chunk goes only when the next one is queued or is
  // being taken from the slot, and the MAC stays with the slot until the last
  // chunk. The queue of each slot is the stage register and two places, and
  // a grant is given only where the stage can move into the queue a cycle
  // after the request is taken.
  typedef struct packed {
    logic                             first;
    logic                             last;
    logic                             inverse;
    logic                             partial;
    logic [IDX_W-1:0]                 row;
    logic [IDX_W-1:0]                 col;
    logic signed [LANES-1:0][W_W-1:0] a_re;
    logic signed [LANES-1:0][W_W-1:0] a_im;
    logic signed [LANES-1:0][L_W-1:0] b_re;
    logic signed [LANES-1:0][L_W-1:0] b_im;
  } op_t;

  logic [SLOTS-1:0]      issue_req_q;
  op_t  [SLOTS-1:0]      issue_stage_q;
  logic [SLOTS-1:0]      issue_gnt_q;
  logic [SLOTS-1:0]      issue_gnt_d_q;
  logic [SLOTS-1:0]      issue_taken;  // the stage holds a granted chunk
  logic [SLOTS-1:0]      queue_valid;
  op_t  [SLOTS-1:0]      queue_head;
  logic [SLOTS-1:0][1:0] queue_count;
  logic [SLOTS-1:0]      queue_room;
  logic [SLOTS-1:0]      queue_push;
  logic [SLOTS-1:0]      queue_pop;
  logic [SLOTS-1:0]      head_valid;
  op_t  [SLOTS-1:0]      head;
  logic [SLOTS-1:0]      next_ready;
  logic [SLOTS-1:0]      eligible;
  logic [SLOTS-1:0]      factoring;  // eligible head of the factorization
  logic [SLOTS-1:0]      pressing;  // eligible head that its slot's loop waits on
  logic [SLOTS-1:0]      candidate;
  logic                  issue_valid;
  logic                  issue_slot;
  logic                  lock_q;
  logic                  lock_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_req_q   <= '0;
      issue_gnt_d_q <= '0;
    end else begin
      issue_req_q   <= slot_issue_req_i;
      issue_gnt_d_q <= issue_gnt_q;
    end
  end

  assign issue_taken = issue_req_q & issue_gnt_d_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      issue_stage_q[s] <= '{
          first: slot_issue_first_i[s],
          last: slot_issue_last_i[s],
          inverse: slot_issue_inverse_i[s],
          partial: slot_issue_partial_i[s],
          row: slot_issue_row_i[s],
          col: slot_issue_col_i[s],
          a_re: slot_lane_a_re_i[s],
          a_im: slot_lane_a_im_i[s],
          b_re: slot_lane_b_re_i[s],
          b_im: slot_lane_b_im_i[s]
      };
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_issue
    bzf_fifo #(
        .WIDTH($bits(op_t)),
        .DEPTH(2)
    ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push[s]),
      .in_ready_o (queue_room[s]),
      .in_data_i  (issue_stage_q[s]),
      .out_valid_o(queue_valid[s]),
      .out_ready_i(queue_pop[s]),
      .out_data_o (queue_head[s]),
      .count_o    (queue_count[s])
    );

    // The stage is taken straight to the MAC when the queue is empty.
    assign head_valid[s] = queue_valid[s] || issue_taken[s];
    assign head[s] = queue_valid[s] ? queue_head[s] : issue_stage_q[s];
    assign next_ready[s] = (3'(queue_count[s]) + 3'(issue_taken[s]) >= 3'd2) || issue_gnt_q[s];
    assign eligible[s] = head_valid[s] && (head[s].last || next_ready[s]);
    assign queue_pop[s] = issue_valid && (issue_slot == 1'(s)) && queue_valid[s];
    assign queue_push[s] = issue_taken[s] &&
                           !(issue_valid && (issue_slot == 1'(s)) && !queue_valid[s]);
  end

  // A head that the loop of its slot waits on goes first: d_0, the partial
  // and row j+1 of a column of the factorization, and the diagonal and row
  // j+1 of a column of the inverse. Then a head of the factorization goes
  // ahead of the other slot's inverse, and the older slot breaks ties. The
  // factorization uses the MAC in short bursts between pivots, and the order
  // drives the two slots apart until the inverse of one runs beside the
  // factorization of the other. Under age order alone they stayed in step
  // and met in their inverses, which need the MAC most.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      factoring[s] = eligible[s] && !head[s].inverse;
      pressing[s]  = eligible[s] && (head[s].partial || (head[s].row == head[s].col) ||
                                     (head[s].row == head[s].col + IDX_W'(1)));
    end
  end

  assign candidate   = (pressing != '0) ? pressing : ((factoring != '0) ? factoring : eligible);
  assign issue_slot  = lock_q ? lock_slot_q : (candidate[older_q] ? older_q : !older_q);
  assign issue_valid = lock_q || eligible[issue_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_slot_q <= 1'b0;
      issue_gnt_q <= '0;
    end else begin
      if (issue_valid) begin
        lock_q      <= !head[issue_slot].last;
        lock_slot_q <= issue_slot;
      end else begin
        lock_q <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        issue_gnt_q[s] <= (3'(queue_count[s]) + 3'(queue_push[s]) - 3'(queue_pop[s]) +
                           3'(issue_gnt_q[s])) <= 3'd1;
      end
    end
  end

  assign slot_issue_gnt_o = issue_gnt_q;

  assign mac_valid_o = issue_valid;
  assign mac_first_o = head[issue_slot].first;
  assign mac_last_o = head[issue_slot].last;
  assign mac_info_o = {
    issue_slot,
    head[issue_slot].inverse,
    head[issue_slot].partial,
    head[issue_slot].row,
    head[issue_slot].col
  };
  assign mac_a_re_o = head[issue_slot].a_re;
  assign mac_a_im_o = head[issue_slot].a_im;
  assign mac_b_re_o = head[issue_slot].b_re;
  assign mac_b_im_o = head[issue_slot].b_im;

  // REPORT
  // The scheduler decodes the report further, so it leaves from registers.
  // A slot is acknowledged once, and the flag is held until its request has
  // been seen to fall.
  logic [SLOTS-1:0] acked_q;
  logic [SLOTS-1:0] done_ready;

  assign done_ready = done_req_q & ~acked_q & aux_clear;
  assign done_slot  = done_ready[older_q] ? older_q : !older_q;
  assign done_take  = (done_ready != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_req_q      <= '0;
      sb_q            <= '0;
      singular_q      <= '0;
      acked_q         <= '0;
      slot_done_ack_o <= '0;
      done_valid_o    <= 1'b0;
      done_o          <= '0;
      done_singular_o <= 1'b0;
    end else begin
      done_req_q <= slot_done_req_i;
      sb_q       <= slot_sb_i;
      singular_q <= slot_singular_i;
      for (int s = 0; s < SLOTS; s++) begin
        if (!done_req_q[s]) begin
          acked_q[s] <= 1'b0;
        end else if (done_take && done_slot == 1'(s)) begin
          acked_q[s] <= 1'b1;
        end
        slot_done_ack_o[s] <= done_take && (done_slot == 1'(s));
      end
      done_valid_o    <= done_take;
      done_o          <= sb_q[done_slot];
      done_singular_o <= singular_q[done_slot];
    end
  end

  // WRITEBACK STROBES
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_wb_done_o[s]       = wb_done_i && (wb_slot_i == 1'(s));
      slot_pivot_valid_o[s]   = wb_pivot_valid_i && (wb_slot_i == 1'(s));
      slot_partial_valid_o[s] = wb_partial_valid_i && (wb_slot_i == 1'(s));
      slot_we_o[s]            = wb_we_i && (wb_slot_i == 1'(s));
      slot_saturated_o[s]     = wb_saturated_i && (wb_slot_i == 1'(s));
    end
  end

  // ASSERTIONS
  localparam int unsigned ISSUE_WAIT_LIMIT = 2 * NUM_LAYER;
  localparam int unsigned WAIT_W = $clog2(ISSUE_WAIT_LIMIT + 2);

  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(accept) - 2'(done_valid_o);
    end
  end

  // An offer can be withdrawn before it is taken, so only its payload is held.
  `BZF_ASSERT(c_in_stable, (c_valid_i && !c_ready_o) |=> (!c_valid_i || $stable(c_sb_i)))
  `BZF_ASSERT_HANDSHAKE(aux_out, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT_HANDSHAKE(rcp_out, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT_KNOWN(done_known, done_valid_o)
  `BZF_ASSERT_KNOWN(issue_known, issue_valid)
  `BZF_ASSERT(in_flight_limit, in_flight_q <= 2'd2)
  `BZF_ASSERT(done_matches_accept, done_valid_o |-> in_flight_q != '0)
  for (genvar s = 0; s < SLOTS; s++) begin : g_check
    // A slot is granted the read that the port took, or the write that was
    // queued for it.
    logic [AUX_W-1:0] offered_q;
    logic [IDX_W-1:0] granted_word_q;

    always_ff @(posedge clk_i) begin
      offered_q      <= aux_offer[s];
      granted_word_q <= grant_word_q[s];
    end

    `BZF_ASSERT(read_grant_matches_port,
                slot_aux_gnt_o[s] && !grant_write_q[s] |->
                {slot_aux_we_i[s], slot_aux_word_i[s], slot_aux_data_i[s]} == offered_q)
    `BZF_ASSERT(write_grant_matches_queue,
                slot_aux_gnt_o[s] && grant_write_q[s] |->
                slot_aux_we_i[s] && slot_aux_word_i[s] == grant_word_q[s])
    `BZF_ASSERT(ahead_capture_is_write,
                ahead_taken_q[s] |->
                aux_req_q[s] && aux_stage_q[s][AUX_W-1:WRITE_W-IDX_W] == {1'b1, granted_word_q})
    `BZF_ASSERT(write_queue_room, !write_push[s] || write_room[s])
  end
  `BZF_ASSERT(aux_gnt_only_on_req, (slot_aux_gnt_o & ~slot_aux_req_i) == '0)
  `BZF_ASSERT(rcp_ready_only_on_valid, (slot_rcp_ready_o & ~slot_rcp_valid_i) == '0)
  `BZF_ASSERT(issue_queue_room, (queue_push & ~queue_room) == '0)
  `BZF_ASSERT(chunks_stay_together, lock_q |-> head_valid[lock_slot_q])
  for (genvar s = 0; s < SLOTS; s++) begin : g_wait
    // An eligible head waits at most for one column of the other slot, which
    // then waits on a pivot or on its drain.
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (eligible[s] && !(issue_valid && issue_slot == 1'(s))) begin
        wait_q <= (wait_q == '1) ? wait_q : wait_q + WAIT_W'(1);
      end else begin
        wait_q <= '0;
      end
    end

    `BZF_ASSERT(issue_wait_bounded, wait_q <= WAIT_W'(ISSUE_WAIT_LIMIT))
  end
  `BZF_ASSERT(response_tag_is_slot, rcp_resp_valid_i |-> rcp_resp_i.tag < tag_t'(SLOTS))
  `BZF_ASSERT_INIT(two_chunks_at_most, NUM_LAYER <= 2 * LANES)
  `BZF_ASSERT(start_only_when_idle, (slot_start_o & ~slot_idle_i) == '0)

endmodule
