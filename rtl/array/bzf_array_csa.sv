// Carry-save reduction of rows to a sum and a carry word, three rows to two a level.
module bzf_array_csa
  import bzf_array_pkg::*;
#(
  parameter int unsigned ROWS  = 3,
  parameter int unsigned WIDTH = 8
) (
  input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
  output logic [WIDTH-1:0]            sum_o,
  output logic [WIDTH-1:0]            carry_o
);

  `include "bzf_assert.svh"

  localparam int unsigned LEVELS = reduce_levels(ROWS);

  // Rows left after this many levels.
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  // LEVELS
  // Each group of three rows becomes a sum and a carry word, and rows left
  // over pass to the next level as they are.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(level);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = IN_ROWS - GROUPS;

    logic [ IN_ROWS-1:0][WIDTH-1:0] rows_in;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_out;

    if (level == 0) begin : g_first
      assign rows_in = rows_i;
    end else begin : g_next
      assign rows_in = g_level[level-1].rows_out;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [WIDTH-1:0] first;
      logic [WIDTH-1:0] second;
      logic [WIDTH-1:0] third;

      assign first               = rows_in[3*group];
      assign second              = rows_in[3*group+1];
      assign third               = rows_in[3*group+2];
      assign rows_out[2*group]   = first ^ second ^ third;
      assign rows_out[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar rest = 3 * GROUPS; rest < IN_ROWS; rest++) begin : g_rest
      assign rows_out[rest-GROUPS] = rows_in[rest];
    end
  end

  assign sum_o   = g_level[LEVELS-1].rows_out[0];
  assign carry_o = g_level[LEVELS-1].rows_out[1];

  `BZF_ASSERT_INIT(a_csa_rows, ROWS >= 3 && rows_after(LEVELS) == 2)

endmodule
