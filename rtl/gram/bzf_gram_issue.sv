// H row reads and the tree-mode operand sets of one Gram pass.
module bzf_gram_issue
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_gram_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,   // subband accepted; the fields below hold from the next cycle
  input car_t car_i,
  input ctx_t ctx_i,
  input age_t age_i,
  input logic pass_en_i, // the pass may be requested and issued

  // ARRAY
  output logic       pass_req_o,
  output age_t       pass_age_o,
  input  logic       pass_gnt_i,
  output logic       pass_done_o,
  output logic       issue_valid_o,
  input  logic       issue_ready_i,
  output arr_issue_t issue_o,

  // H ROWS
  output logic       hrd_req_o,
  output hrow_addr_t hrd_addr_o,
  input  logic       hrd_gnt_i,
  input  logic       hrd_rvalid_i,
  input  hrow_t      hrd_rdata_i
);

  `include "bzf_assert.svh"

  localparam int unsigned SEG_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam int unsigned SEG_SLOTS = 2 ** SEG_W;  // every value of the segment count
  localparam int unsigned ROW_FIFO_DEPTH = 3;
  localparam int unsigned FIFO_CNT_W = $clog2(ROW_FIFO_DEPTH + 1);

  function automatic cplx18_t widen(cplx16_t entry);
    cplx18_t out;
    out.re = MANT_W'(entry.re);
    out.im = MANT_W'(entry.im);
    return out;
  endfunction

  function automatic cplx18_t conj18(cplx18_t entry);
    cplx18_t out;
    out.re = entry.re;
    out.im = -entry.im;
    return out;
  endfunction

  // H ROW READS
  // Row i is read once as the stationary row and then rows i..K-1 stream
  // against it, so row j is read j + 1 times in all.
  logic                   rd_active_q;
  logic  [   LAYER_W-1:0] rd_stat_q;
  logic  [   LAYER_W-1:0] rd_row_q;
  logic                   rd_inflight_q;
  logic                   rd_fire;
  logic                   fifo_in_ready;
  logic                   fifo_valid;
  logic                   fifo_pop;
  hrow_t                  fifo_row;
  logic  [FIFO_CNT_W-1:0] fifo_count;

  // Reads are issued against credits so that every row in flight has a FIFO place.
  assign hrd_req_o = rd_active_q &&
                     ((FIFO_CNT_W + 1)'(fifo_count) + (FIFO_CNT_W + 1)'(rd_inflight_q) <
                      (FIFO_CNT_W + 1)'(ROW_FIFO_DEPTH));
  assign hrd_addr_o = '{car: car_i, ctx: ctx_i, row: rd_row_q};
  assign rd_fire = hrd_req_o && hrd_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q   <= 1'b0;
      rd_stat_q     <= '0;
      rd_row_q      <= '0;
      rd_inflight_q <= 1'b0;
    end else begin
      rd_inflight_q <= rd_fire;
      if (start_i) begin
        rd_active_q <= 1'b1;
        rd_stat_q   <= '0;
        rd_row_q    <= '0;
      end else if (rd_fire) begin
        if (rd_row_q == LAYER_W'(NUM_LAYER - 1)) begin
          if (rd_stat_q == LAYER_W'(NUM_LAYER - 1)) begin
            rd_active_q <= 1'b0;
          end
          rd_stat_q <= rd_stat_q + LAYER_W'(1);
          rd_row_q  <= rd_stat_q + LAYER_W'(1);
        end else begin
          rd_row_q <= rd_row_q + LAYER_W'(1);
        end
      end
    end
  end

  bzf_fifo #(
      .WIDTH($bits(hrow_t)),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (hrd_rvalid_i),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (hrd_rdata_i),
    .out_valid_o(fifo_valid),
    .out_ready_i(fifo_pop),
    .out_data_o (fifo_row),
    .count_o    (fifo_count)
  );

  // ISSUE
  logic       [LAYER_W-1:0] is_stat_q;
  logic       [LAYER_W-1:0] is_row_q;
  logic       [  SEG_W-1:0] is_seg_q;
  pair_t                    is_pair_q;
  logic                     pass_own_q;
  hrow_t                    stat_row_q;
  logic                     stage_ready;
  logic                     load;
  logic                     seg_last;
  logic                     on_diag;
  logic                     pass_last;
  arr_issue_t               issue_d;
  arr_issue_t               issue_q;
  logic                     issue_valid_q;
  logic                     issue_done_q;  // final operand set of the pass

  // Operand sets go through one register ahead of the port, which loads whenever it is
  // empty or being taken, so the issue rate stays one a cycle.
  assign seg_last      = (is_seg_q == SEG_W'(SEGS - 1));
  assign on_diag       = (is_row_q == is_stat_q);
  assign pass_last     = seg_last && (is_pair_q == PAIR_W'(NUM_PAIR - 1));
  assign pass_req_o    = pass_en_i && !pass_own_q;
  assign pass_age_o    = age_i;
  assign stage_ready   = !issue_valid_q || issue_ready_i;
  assign load          = pass_en_i && pass_gnt_i && fifo_valid && stage_ready;
  assign fifo_pop      = load && seg_last;
  assign issue_valid_o = issue_valid_q;
  assign issue_o       = issue_q;
  assign pass_done_o   = issue_valid_q && issue_ready_i && issue_done_q;

  // The rows are padded to every value of the segment count, so that the
  // segment select stays in bounds.
  cplx16_t [SEG_SLOTS*NUM_LANE-1:0] fifo_pad;
  cplx16_t [SEG_SLOTS*NUM_LANE-1:0] stat_pad;

  always_comb begin
    fifo_pad              = '0;
    stat_pad              = '0;
    fifo_pad[NUM_ANT-1:0] = fifo_row;
    stat_pad[NUM_ANT-1:0] = stat_row_q;
  end

  // The stationary row comes straight from the FIFO while row i itself streams.
  always_comb begin
    issue_d       = '0;
    issue_d.mode  = ARR_TREE;
    issue_d.first = (is_seg_q == '0);
    issue_d.last  = seg_last;
    issue_d.shift = '0;
    issue_d.tag   = tag_t'(is_pair_q);
    for (int unsigned lane = 0; lane < NUM_LANE; lane++) begin
      issue_d.a[lane] = widen(on_diag ? fifo_pad[int'(is_seg_q)*NUM_LANE+lane] :
                              stat_pad[int'(is_seg_q)*NUM_LANE+lane]);
      issue_d.b[lane] = conj18(widen(fifo_pad[int'(is_seg_q)*NUM_LANE+lane]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= 1'b0;
    end else if (load) begin
      issue_valid_q <= 1'b1;
      issue_done_q  <= pass_last;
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
      is_stat_q  <= '0;
      is_row_q   <= '0;
      is_seg_q   <= '0;
      is_pair_q  <= '0;
      pass_own_q <= 1'b0;
    end else begin
      if (start_i) begin
        is_stat_q  <= '0;
        is_row_q   <= '0;
        is_seg_q   <= '0;
        is_pair_q  <= '0;
        pass_own_q <= 1'b0;
      end else begin
        if (pass_req_o && pass_gnt_i) begin
          pass_own_q <= 1'b1;
        end
        if (load) begin
          is_seg_q <= seg_last ? '0 : is_seg_q + SEG_W'(1);
        end
        if (fifo_pop) begin
          is_pair_q <= is_pair_q + PAIR_W'(1);
          if (is_row_q == LAYER_W'(NUM_LAYER - 1)) begin
            is_stat_q <= is_stat_q + LAYER_W'(1);
            is_row_q  <= is_stat_q + LAYER_W'(1);
          end else begin
            is_row_q <= is_row_q + LAYER_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop && on_diag) begin
      stat_row_q <= fifo_row;
    end
  end

  `BZF_ASSERT_HANDSHAKE(a_hrd, hrd_req_o, hrd_gnt_i, hrd_addr_o)
  `BZF_ASSERT_HANDSHAKE(a_issue, issue_valid_o, issue_ready_i, issue_o)
  `BZF_ASSERT(a_pass_req_held, pass_req_o && !pass_gnt_i |=> pass_req_o)
  `BZF_ASSERT(a_issue_granted, issue_valid_o |-> pass_gnt_i)
  `BZF_ASSERT(a_row_expected, hrd_rvalid_i |-> rd_inflight_q && fifo_in_ready)
  `BZF_ASSERT(a_pop_valid, fifo_pop |-> fifo_valid)
  `BZF_ASSERT(a_seg_range, load |-> (32'(is_seg_q) < SEGS))
  `BZF_ASSERT(a_fifo_empty_at_start, start_i |-> !fifo_valid && !rd_inflight_q)
  `BZF_COVER(c_issue_stall, issue_valid_o && !issue_ready_i)
  `BZF_COVER(c_hrd_stall, hrd_req_o && !hrd_gnt_i)

endmodule
