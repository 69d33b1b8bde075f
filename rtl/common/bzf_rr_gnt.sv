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

  logic [    N-1:0] above_q;  // clients after the last pick, searched first
  logic [    N-1:0] search;
  logic [    N-1:0] pick;
  logic [IDX_W-1:0] pick_idx;
  logic [    N-1:0] above;
  logic [    N-1:0] gnt_q;
  logic [IDX_W-1:0] gnt_idx_q;

  // PICK
  // The search mask is a register, so a request passes only a short priority pick on its way
  // to the grant. A held request is granted within one round, and a client that is granted in
  // a cycle where it no longer requests leaves the grant unused.
  assign search = ((req_i & above_q) != '0) ? (req_i & above_q) : req_i;

  always_comb begin
    pick     = '0;
    pick_idx = '0;
    for (int client = N - 1; client >= 0; client--) begin
      if (search[client]) begin
        pick         = '0;
        pick[client] = 1'b1;
        pick_idx     = IDX_W'(client);
      end
    end
  end

  always_comb begin
    above = '0;
    for (int client = 1; client < N; client++) begin
      above[client] = above[client-1] || search[client-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q   <= '1;
      gnt_q     <= '0;
      gnt_idx_q <= '0;
    end else begin
      if (req_i != '0) begin
        above_q <= above;
      end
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
