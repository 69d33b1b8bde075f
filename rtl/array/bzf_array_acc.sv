// Accumulator of one signed component, added in two halves with the carry kept apart.
module bzf_array_acc
  import bzf_pkg::*;
  import bzf_array_pkg::*;
#(
  parameter int unsigned VALUE_W = PROD_W
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      en_i,
  input  logic                      first_i,  // start a new sum with this value
  input  logic signed [VALUE_W-1:0] value_i,
  output logic signed [  ACC_W-1:0] sum_o     // settled sum, a cycle after the value is taken
);

  `include "bzf_assert.svh"

  localparam int unsigned HIGH_W = ACC_W - ACC_LOW_W;

  logic signed [    ACC_W-1:0] value_ext;
  logic        [ACC_LOW_W-1:0] low_q;
  logic        [   HIGH_W-1:0] high_q;
  logic                        carry_q;
  logic        [  ACC_LOW_W:0] low_sum;
  logic        [   HIGH_W-1:0] high_sum;

  assign value_ext = ACC_W'(value_i);

  // SPLIT ADD
  // The carry out of the low half enters the high half one addition later and
  // is settled on the way out, so neither adder is wider than half the sum.
  always_comb begin
    if (first_i) begin
      low_sum  = {1'b0, value_ext[ACC_LOW_W-1:0]};
      high_sum = value_ext[ACC_W-1:ACC_LOW_W];
    end else begin
      low_sum  = {1'b0, low_q} + {1'b0, value_ext[ACC_LOW_W-1:0]};
      high_sum = high_q + value_ext[ACC_W-1:ACC_LOW_W] + HIGH_W'(carry_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      low_q   <= low_sum[ACC_LOW_W-1:0];
      carry_q <= low_sum[ACC_LOW_W];
      high_q  <= high_sum;
    end
  end

  // SETTLED SUM
  // The carry is added to the low part of the high half in a register stage
  // and to the rest after it, so neither increment is longer than a quarter of
  // the sum.
  localparam int unsigned MID_W = HIGH_W / 2;
  localparam int unsigned TOP_W = HIGH_W - MID_W;

  logic [ACC_LOW_W-1:0] settle_low_q;
  logic [    MID_W-1:0] settle_mid_q;
  logic [    TOP_W-1:0] settle_top_q;
  logic                 settle_carry_q;

  always_ff @(posedge clk_i) begin
    {settle_carry_q, settle_mid_q} <= (MID_W + 1)'(high_q[MID_W-1:0]) + (MID_W + 1)'(carry_q);
    settle_top_q <= high_q[HIGH_W-1:MID_W];
    settle_low_q <= low_q;
  end

  assign sum_o = {settle_top_q + TOP_W'(settle_carry_q), settle_mid_q, settle_low_q};

  `BZF_ASSERT_INIT(a_acc_input_fits, VALUE_W <= ACC_W)
  `BZF_ASSERT(a_acc_value_known, en_i |-> !$isunknown({first_i, value_i}))

endmodule
