// Pass arbiter that hands the issue slot to the oldest requesting client.
module bzf_array_arb
  import bzf_pkg::*;
  import bzf_array_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic    [ARR_CLIENTS-1:0] pass_req_i,
  input  age_t    [ARR_CLIENTS-1:0] pass_age_i,
  input  logic                      pass_end_i,     // final issue transfer of the current pass
  output logic    [ARR_CLIENTS-1:0] pass_gnt_o,
  output logic                      owner_valid_o,
  output client_t                   owner_o
);

  `include "bzf_assert.svh"

  logic    owner_valid_q;
  client_t owner_q;
  logic    boundary;
  logic    winner_valid;
  client_t winner;
  age_t    winner_age;

  // OLDEST REQUEST
  // Ages are compared by their wrapped difference. Clients are visited in
  // index order and only a strictly older age displaces the current pick, so
  // ties go to the lower index.
  always_comb begin
    winner_valid = 1'b0;
    winner       = '0;
    winner_age   = '0;
    for (int unsigned client = 0; client < ARR_CLIENTS; client++) begin
      if (pass_req_i[client] && (!winner_valid || $signed(
              pass_age_i[client] - winner_age
          ) < 0)) begin
        winner_valid = 1'b1;
        winner       = client_t'(client);
        winner_age   = pass_age_i[client];
      end
    end
  end

  // OWNER
  assign boundary = !owner_valid_q || pass_end_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
    end else if (boundary) begin
      owner_valid_q <= winner_valid;
      owner_q       <= winner;
    end
  end

  always_comb begin
    pass_gnt_o = '0;
    if (owner_valid_q) begin
      pass_gnt_o[owner_q] = 1'b1;
    end
  end

  assign owner_valid_o = owner_valid_q;
  assign owner_o       = owner_q;

  `BZF_ASSERT(a_arb_one_grant, $onehot0(pass_gnt_o))
  `BZF_ASSERT(a_arb_owner_range, owner_valid_q |-> (owner_q < client_t'(ARR_CLIENTS)))
  `BZF_ASSERT(a_arb_end_by_owner, pass_end_i |-> owner_valid_q)
  `BZF_ASSERT(a_arb_hold_off_boundary, !boundary |=> $stable(pass_gnt_o))
  `BZF_ASSERT(a_arb_grant_requester, boundary |=> (pass_gnt_o == '0) || ((pass_gnt_o & $past
                                     (pass_req_i)) != '0))
  `BZF_ASSERT(a_arb_no_idle_request, boundary && (pass_req_i != '0) |=> owner_valid_q)
  `BZF_ASSERT_KNOWN(a_arb_grant_known, pass_gnt_o)

endmodule
