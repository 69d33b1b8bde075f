// Round-robin grant held in a register and picked from the requests of the cycle before.
module bzf_rr_gnt #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [    N-1:0] req_i,
  output logic [    N-1:0] gnt_o,
  output logic [IDX_W-1:0] gnt_idx_o
);

  `include "bzf_assert.svh"

  logic [    N-1:0] pick;
  logic [IDX_W-1:0] pick_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             pick_valid;  // a pick is one-hot, so its OR is not needed
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    N-1:0] gnt_q;
  logic [IDX_W-1:0] gnt_idx_q;

  // The pointer moves past every pick, so a held request is granted within one round. A client
  // that is granted in a cycle where it no longer requests leaves the grant unused.
  bzf_rr_arb #(
      .N(N)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .accept_i   (1'b1),
    .gnt_o      (pick),
    .gnt_idx_o  (pick_idx),
    .gnt_valid_o(pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q     <= '0;
      gnt_idx_q <= '0;
    end else begin
      gnt_q     <= pick;
      gnt_idx_q <= pick_idx;
    end
  end

  assign gnt_o     = gnt_q;
  assign gnt_idx_o = gnt_idx_q;

  `BZF_ASSERT(a_gnt_onehot, $onehot0(gnt_o))
  `BZF_ASSERT(a_gnt_index, (gnt_o != '0) |-> gnt_o[gnt_idx_o])
  `BZF_ASSERT(a_gnt_after_req, (gnt_o != '0) |-> ($past(req_i) & gnt_o) != '0)
  `BZF_ASSERT_KNOWN(a_gnt_known, gnt_o)

  for (genvar client = 0; client < N; client++) begin : g_wait
    `BZF_ASSERT(a_req_served, req_i[client] && !gnt_o[client] |-> ##[1:N] gnt_o[client])
  end

endmodule
