// Operand feed of the weight product: X column prefetch, H row reads and array issue.
module bzf_prod_feed
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_prod_pkg::*;
(
  input logic    clk_i,
  input logic    rst_ni,
  input logic    start_i,  // a subband was accepted
  input logic    zero_i,  // with the accept: no product pass
  input logic    run_i,
  input logic    context_ready_i,  // shifts and t_max are valid
  input car_t    car_i,
  input ctx_t    ctx_i,
  input tvec_t   tshift_i,
  input tshift_t tmax_i,
  input logic    wr_space_i,

  // array client
  output logic       pass_req_o,
  input  logic       pass_gnt_i,
  output logic       pass_done_o,
  output logic       issue_valid_o,
  input  logic       issue_ready_i,
  output arr_issue_t issue_o,

  // H rows
  output logic       hrd_req_o,
  output hrow_addr_t hrd_addr_o,
  input  logic       hrd_gnt_i,
  input  logic       hrd_rvalid_i,
  input  hrow_t      hrd_rdata_i,

  // X columns
  output logic     aux_req_o,
  output aux_req_t aux_o,
  input  logic     aux_gnt_i,
  input  logic     aux_rvalid_i,
  input  krow_t    aux_rdata_i
);

  `include "bzf_assert.svh"

  // SIZES
  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned L = NUM_LANE;
  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned SEG_SLOTS = 2 ** SEG_W;
  localparam int unsigned COL_CNT_W = $clog2(K + 1);
  localparam int unsigned HFIFO_DEPTH = 3;
  localparam int unsigned READ_CNT_W = $clog2(P_CYCLES + 1);

  // conj(H) as it waits for the issue, negated on the way in to keep the negation off
  // the issue path
  typedef struct packed {
    logic signed [IN_W:0]   im;
    logic signed [IN_W-1:0] re;
  } conj_t;

  // X COLUMN PREFETCH, two column registers
  krow_t                 xcol_q                              [2];
  logic  [          1:0] xcol_valid_q;
  logic  [COL_CNT_W-1:0] x_next_q;
  logic                  x_wait_q;
  logic                  x_wait_slot_q;
  logic                  col_used;  // last issue of a column

  assign aux_req_o = run_i && (x_next_q < COL_CNT_W'(K)) && !x_wait_q && !xcol_valid_q[x_next_q[0]];

  always_comb begin
    aux_o      = '0;
    aux_o.we   = 1'b0;
    aux_o.car  = car_i;
    aux_o.ctx  = ctx_i;
    aux_o.word = x_next_q[LAYER_W-1:0];
  end

  // ISSUE CONTROL
  logic                     pass_active_q;
  logic                     pass_started_q;
  logic       [LAYER_W-1:0] iss_row_q;
  logic       [  SEG_W-1:0] iss_seg_q;
  logic       [LAYER_W-1:0] iss_col_q;
  logic                     stage_ready;
  logic                     load;
  logic                     issue_fire;
  logic                     issue_final;
  logic                     hfifo_valid;
  conj_t      [      L-1:0] hfifo_data;
  arr_issue_t               issue_d;
  arr_issue_t               issue_q;
  logic                     issue_valid_q;
  logic                     issue_done_q;  // final operand set of the pass

  // Operand sets go through one register ahead of the port, which loads whenever it is
  // empty or being taken, so the issue rate stays one a cycle.
  assign pass_req_o = run_i && context_ready_i && !pass_started_q && xcol_valid_q[0] && wr_space_i;
  assign stage_ready = !issue_valid_q || issue_ready_i;
  assign load = pass_active_q && pass_gnt_i && hfifo_valid && xcol_valid_q[iss_col_q[0]] &&
                stage_ready;
  assign issue_final = (iss_col_q == LAYER_W'(K - 1)) && (iss_seg_q == SEG_W'(SEGS - 1)) &&
                       (iss_row_q == LAYER_W'(K - 1));
  assign col_used = load && (iss_seg_q == SEG_W'(SEGS - 1)) && (iss_row_q == LAYER_W'(K - 1));
  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;
  assign issue_fire = issue_valid_q && issue_ready_i;
  assign pass_done_o = issue_fire && issue_done_q;

  // lane l multiplies conj(H[i][seg*L + l]) by X[i][k]
  always_comb begin
    issue_d = '0;
    issue_d.mode = ARR_LANE;
    issue_d.first = (iss_row_q == '0);
    issue_d.last = (iss_row_q == LAYER_W'(K - 1));
    issue_d.shift = SHIFT_W'(tmax_i - tshift_i[iss_row_q]);
    issue_d.tag = {3'(iss_seg_q), 5'(iss_col_q)};
    for (int unsigned l = 0; l < L; l++) begin
      issue_d.a[l].re = MANT_W'(hfifo_data[l].re);
      issue_d.a[l].im = MANT_W'(hfifo_data[l].im);
      issue_d.b[l] = xcol_q[iss_col_q[0]][iss_row_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= 1'b0;
    end else if (load) begin
      issue_valid_q <= 1'b1;
      issue_done_q  <= issue_final;
    end else if (issue_ready_i) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      issue_q <= issue_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q  <= 1'b0;
      pass_started_q <= 1'b0;
      iss_row_q      <= '0;
      iss_seg_q      <= '0;
      iss_col_q      <= '0;
      xcol_valid_q   <= '0;
      x_next_q       <= '0;
      x_wait_q       <= 1'b0;
      x_wait_slot_q  <= 1'b0;
    end else begin
      if (start_i) begin
        pass_started_q <= 1'b0;
        iss_row_q      <= '0;
        iss_seg_q      <= '0;
        iss_col_q      <= '0;
        x_next_q       <= '0;
      end
      if (pass_req_o && pass_gnt_i) begin
        pass_active_q  <= 1'b1;
        pass_started_q <= 1'b1;
      end
      if (load) begin
        if (iss_row_q == LAYER_W'(K - 1)) begin
          iss_row_q <= '0;
          if (iss_seg_q == SEG_W'(SEGS - 1)) begin
            iss_seg_q <= '0;
            iss_col_q <= iss_col_q + LAYER_W'(1);
          end else begin
            iss_seg_q <= iss_seg_q + SEG_W'(1);
          end
        end else begin
          iss_row_q <= iss_row_q + LAYER_W'(1);
        end
        if (issue_final) begin
          pass_active_q <= 1'b0;
        end
      end

      if (aux_req_o && aux_gnt_i) begin
        x_wait_q      <= 1'b1;
        x_wait_slot_q <= x_next_q[0];
        x_next_q      <= x_next_q + COL_CNT_W'(1);
      end
      if (aux_rvalid_i) begin
        x_wait_q <= 1'b0;
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (aux_rvalid_i && x_wait_slot_q == slot[0]) begin
          xcol_valid_q[slot] <= 1'b1;
        end else if (col_used && iss_col_q[0] == slot[0]) begin
          xcol_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aux_rvalid_i) begin
      xcol_q[x_wait_slot_q] <= aux_rdata_i;
    end
  end

  // H ROW READS into a short FIFO ahead of the issue
  logic    [           READ_CNT_W-1:0]        rd_left_q;
  logic    [              LAYER_W-1:0]        rd_row_q;
  logic    [                SEG_W-1:0]        rd_seg_q;
  logic                                       rd_inflight_q;
  logic    [                SEG_W-1:0]        rd_inflight_seg_q;
  logic    [$clog2(HFIFO_DEPTH+1)-1:0]        hfifo_count;
  cplx16_t [                    L-1:0]        hseg_in;
  conj_t   [                    L-1:0]        hfifo_in;
  logic                                       hfifo_in_ready;
  cplx16_t [                 SEGS-1:0][L-1:0] hrow_segs;
  cplx16_t [            SEG_SLOTS-1:0][L-1:0] hseg_slots;

  assign hrd_req_o = pass_active_q && (rd_left_q != '0) &&
                     (32'(hfifo_count) + 32'(rd_inflight_q) < HFIFO_DEPTH);
  assign hrd_addr_o = '{car: car_i, ctx: ctx_i, row: rd_row_q};
  assign hrow_segs = hrd_rdata_i;
  assign hseg_in = hseg_slots[rd_inflight_seg_q];

  // The large build has one segment behind a one-bit index, so the segment select reads a
  // padded view.
  for (genvar slot = 0; slot < SEG_SLOTS; slot++) begin : g_hseg
    assign hseg_slots[slot] = hrow_segs[pad_source(slot, SEGS, SEG_W)];
  end

  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      hfifo_in[l].re = hseg_in[l].re;
      hfifo_in[l].im = -(IN_W + 1)'(hseg_in[l].im);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_left_q         <= '0;
      rd_row_q          <= '0;
      rd_seg_q          <= '0;
      rd_inflight_q     <= 1'b0;
      rd_inflight_seg_q <= '0;
    end else begin
      if (start_i) begin
        rd_left_q <= zero_i ? '0 : READ_CNT_W'(P_CYCLES);
        rd_row_q  <= '0;
        rd_seg_q  <= '0;
      end
      rd_inflight_q <= hrd_req_o && hrd_gnt_i;
      if (hrd_req_o && hrd_gnt_i) begin
        rd_inflight_seg_q <= rd_seg_q;
        rd_left_q         <= rd_left_q - 1'b1;
        if (rd_row_q == LAYER_W'(K - 1)) begin
          rd_row_q <= '0;
          rd_seg_q <= (rd_seg_q == SEG_W'(SEGS - 1)) ? '0 : rd_seg_q + SEG_W'(1);
        end else begin
          rd_row_q <= rd_row_q + LAYER_W'(1);
        end
      end
    end
  end

  bzf_fifo #(
      .WIDTH($bits(hfifo_in)),
      .DEPTH(HFIFO_DEPTH)
  ) u_hfifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (hrd_rvalid_i),
    .in_ready_o (hfifo_in_ready),
    .in_data_i  (hfifo_in),
    .out_valid_o(hfifo_valid),
    .out_ready_i(load),
    .out_data_o (hfifo_data),
    .count_o    (hfifo_count)
  );

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_feed_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT_HANDSHAKE(a_feed_aux, aux_req_o, aux_gnt_i, aux_o)
  `BZF_ASSERT_HANDSHAKE(a_feed_hrd, hrd_req_o, hrd_gnt_i, hrd_addr_o)
  `BZF_ASSERT(a_feed_req_with_space, pass_req_o |-> wr_space_i)
  `BZF_ASSERT(a_feed_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_feed_hfifo_no_drop, hrd_rvalid_i |-> hfifo_in_ready)
  `BZF_ASSERT(a_feed_one_aux_read, aux_rvalid_i |-> x_wait_q)
  `BZF_ASSERT(a_feed_hseg_range, hrd_rvalid_i |-> (32'(rd_inflight_seg_q) < SEGS))

endmodule
