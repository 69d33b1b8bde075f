// Carry-save reduction of N vectors to a sum and a carry vector by full adders.
module bzf_chol_csa #(
  parameter int unsigned N = 8,
  parameter int unsigned W = 88
) (
  input  logic [N-1:0][W-1:0] in_i,
  output logic [W-1:0]        sum_o,
  output logic [W-1:0]        carry_o
);

  `include "bzf_assert.svh"

  // Vectors left after a level of 3:2 adders
  function automatic int unsigned count_after(int unsigned levels);
    int unsigned count;
    count = N;
    for (int l = 0; l < levels; l++) begin
      count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned level_total();
    int unsigned levels;
    levels = 0;
    for (int l = 0; l < 64; l++) begin
      if (count_after(levels) > 2) begin
        levels++;
      end
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_total();

  // Each level is a block of its own, so that no array is both read and
  // written by the same block of logic.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic [W-1:0] vector[N];

    if (l == 0) begin : g_in
      for (genvar n = 0; n < N; n++) begin : g_vector
        assign vector[n] = in_i[n];
      end
    end else begin : g_add
      localparam int unsigned BEFORE = count_after(l - 1);
      localparam int unsigned TRIPLES = BEFORE / 3;
      localparam int unsigned AFTER = count_after(l);

      for (genvar t = 0; t < TRIPLES; t++) begin : g_adder
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] c;

        assign a = g_level[l-1].vector[3*t];
        assign b = g_level[l-1].vector[3*t+1];
        assign c = g_level[l-1].vector[3*t+2];
        assign vector[2*t] = a ^ b ^ c;
        assign vector[2*t+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 2 * TRIPLES; r < AFTER; r++) begin : g_pass
        assign vector[r] = g_level[l-1].vector[r+TRIPLES];
      end

      for (genvar u = AFTER; u < N; u++) begin : g_unused
        assign vector[u] = '0;
      end
    end
  end

  assign sum_o   = g_level[LEVELS].vector[0];
  assign carry_o = (N > 1) ? g_level[LEVELS].vector[1] : '0;

  `BZF_ASSERT_INIT(two_left, count_after(LEVELS) <= 2)

endmodule
