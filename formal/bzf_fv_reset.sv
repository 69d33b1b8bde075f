// Holds the reset low in the first cycle of every formal trace.
module bzf_fv_reset (
  input logic clk_i,
  input logic rst_ni
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

endmodule
