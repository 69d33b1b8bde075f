// Synchronous FIFO in flops with valid/ready on both sides.
module bzf_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 2,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1),
  localparam int unsigned SLOTS = 2 ** PTR_W  // read table padded to every pointer code
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             flush_i,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o,
  output logic [CNT_W-1:0] count_o
);

  `include "bzf_assert.svh"

  logic [WIDTH-1:0]            mem_q      [DEPTH];
  logic [SLOTS-1:0][WIDTH-1:0] read_table;
  logic [PTR_W-1:0]            rd_ptr_q;
  logic [PTR_W-1:0]            wr_ptr_q;
  logic [CNT_W-1:0]            count_q;
  logic                        push;
  logic                        pop;

  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = read_table[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (push && !flush_i && wr_ptr_q == PTR_W'(entry)) begin
        mem_q[entry] <= in_data_i;
      end
    end
  end

  // A DEPTH that is not a power of two leaves pointer codes past the last entry. Their slots
  // repeat the entry SLOTS - DEPTH below, so the read stays in range in every cycle and
  // needs no more select logic than an undefined slot.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read
    localparam int unsigned SOURCE = (slot < DEPTH) ? slot : slot - (SLOTS - DEPTH);
    assign read_table[slot] = mem_q[SOURCE];
  end

  `BZF_ASSERT(a_fifo_no_overflow, push |-> (count_q < CNT_W'(DEPTH)))
  `BZF_ASSERT(a_fifo_no_underflow, pop |-> (count_q != '0))

  // The bound is implied by the width when DEPTH + 1 is a power of two.
  if ((DEPTH + 1) != (1 << CNT_W)) begin : g_count_bound
    `BZF_ASSERT(a_fifo_count_bound, count_q <= CNT_W'(DEPTH))
  end

  if (SLOTS != DEPTH) begin : g_ptr_bound
    `BZF_ASSERT(a_fifo_rd_ptr_range, out_valid_o |-> (rd_ptr_q < PTR_W'(DEPTH)))
    `BZF_ASSERT(a_fifo_wr_ptr_range, push |-> (wr_ptr_q < PTR_W'(DEPTH)))
  end

endmodule
