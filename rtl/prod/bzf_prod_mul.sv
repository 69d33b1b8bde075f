// Unsigned multiply in three stages: four slice products, two pair sums and the total.
module bzf_prod_mul #(
  parameter  int unsigned A_W = 18,
  parameter  int unsigned B_W = 18,
  localparam int unsigned P_W = A_W + B_W
) (
  input  logic           clk_i,
  input  logic [A_W-1:0] a_i,
  input  logic [B_W-1:0] b_i,
  output logic [P_W-1:0] prod_o  // a_i * b_i of three cycles before
);

  localparam int unsigned SLICE_W = (B_W + 3) / 4;
  localparam int unsigned PART_W = A_W + SLICE_W;
  localparam int unsigned PAIR_W = PART_W + SLICE_W;

  logic [PART_W-1:0] part_q[4];
  logic [PAIR_W-1:0] pair_q[2];
  logic [   P_W-1:0] prod_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < 4; slice++) begin
      part_q[slice] <= PART_W'(a_i) * PART_W'(SLICE_W'((4 * SLICE_W)'(b_i) >> (slice * SLICE_W)));
    end

    for (int unsigned pair = 0; pair < 2; pair++) begin
      pair_q[pair] <= PAIR_W'(part_q[2*pair]) + (PAIR_W'(part_q[2*pair+1]) << SLICE_W);
    end

    prod_q <= P_W'(pair_q[0]) + (P_W'(pair_q[1]) << (2 * SLICE_W));
  end

  assign prod_o = prod_q;

endmodule
