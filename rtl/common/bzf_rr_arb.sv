// Round-robin arbiter with a one-hot grant and a pointer that moves on accept.
module bzf_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [    N-1:0] req_i,
  input  logic             accept_i,    // the granted request was taken this cycle
  output logic [    N-1:0] gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o,
  output logic             gnt_valid_o
);

  `include "bzf_assert.svh"

  logic [IDX_W-1:0] next_q;  // highest priority index

  // GRANT, searching from the pointer
  // The start is clamped so that the wrapped index stays below N even for a
  // pointer out of range. For a power-of-two N the clamp is a constant.
  always_comb begin
    automatic int unsigned start = (32'(next_q) < N) ? 32'(next_q) : 0;
    gnt_o       = '0;
    gnt_idx_o   = '0;
    gnt_valid_o = 1'b0;
    for (int unsigned step = 0; step < N; step++) begin
      automatic int unsigned sum = start + step;
      automatic logic [IDX_W-1:0] idx = IDX_W'((sum >= N) ? sum - N : sum);
      if (!gnt_valid_o && req_i[idx]) begin
        gnt_valid_o = 1'b1;
        gnt_idx_o   = idx;
        gnt_o[idx]  = 1'b1;
      end
    end
  end

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (accept_i && gnt_valid_o) begin
      next_q <= (gnt_idx_o == IDX_W'(N - 1)) ? '0 : gnt_idx_o + IDX_W'(1);
    end
  end

  `BZF_ASSERT(a_arb_pointer_range, 32'(next_q) < N)
  `BZF_ASSERT(a_arb_onehot, $onehot0(gnt_o))
  `BZF_ASSERT(a_arb_grant_requested, (gnt_o & ~req_i) == '0)

endmodule
