// Alignment of the carrier's sigma^2 to the scale of the Gram sums.
module bzf_gram_sigma
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_gram_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        start_i,     // subband accepted; the inputs below hold from the next cycle
  input  logic [15:0] sig_mant_i,
  input  exp_t        sig_exp_i,
  input  exp_t        h_exp_i,     // exponent of the subband's H
  output sig_t        sig_o,
  output logic        sig_ready_o
);

  `include "bzf_assert.svh"

  localparam int unsigned STAGES = 4;

  logic        [STAGES-1:0] stage_q;  // one-hot progress after the start
  logic signed [      10:0] shift_q;
  logic        [      15:0] mant_q;
  logic                     zero_q;
  logic                     sat_q;
  logic                     left_q;
  logic        [       5:0] left_amt_q;
  logic        [       4:0] right_amt_q;
  sig_t                     left_val_q;
  logic                     left_ovf_q;
  logic        [      16:0] biased_q;
  sig_t                     sig_q;
  sig_t                     sig_d;
  logic                     ready_q;

  // The shift is classified, then both shifts are formed, then one is selected, a stage
  // each, to keep the compares and the rounding add off the shifter paths.
  always_comb begin
    if (zero_q) begin
      sig_d = '0;
    end else if (sat_q || (left_q && left_ovf_q)) begin
      sig_d = {SIG_W{1'b1}};
    end else if (left_q) begin
      sig_d = left_val_q;
    end else begin
      sig_d = SIG_W'(biased_q >> right_amt_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q     <= '0;
      shift_q     <= '0;
      mant_q      <= '0;
      zero_q      <= 1'b0;
      sat_q       <= 1'b0;
      left_q      <= 1'b0;
      left_amt_q  <= '0;
      right_amt_q <= '0;
      left_val_q  <= '0;
      left_ovf_q  <= 1'b0;
      biased_q    <= '0;
      sig_q       <= '0;
      ready_q     <= 1'b0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], start_i};
      if (start_i) begin
        ready_q <= 1'b0;
      end
      if (stage_q[0]) begin
        mant_q  <= sig_mant_i;
        shift_q <= 11'(sig_exp_i) + 11'sd30 - (11'(h_exp_i) <<< 1);
      end
      if (stage_q[1]) begin
        zero_q      <= (mant_q == '0) || (shift_q < -11'sd17);
        sat_q       <= shift_q >= 11'sd47;
        left_q      <= shift_q >= 11'sd0;
        left_amt_q  <= shift_q[5:0];
        right_amt_q <= 5'(-shift_q);
      end
      if (stage_q[2]) begin
        automatic logic [62:0] shifted = 63'(mant_q) << left_amt_q;
        left_val_q <= SIG_W'(shifted);
        left_ovf_q <= |shifted[62:SIG_W];
        biased_q   <= 17'(mant_q) + (17'(1) << (right_amt_q - 5'd1));
      end
      if (stage_q[3]) begin
        sig_q   <= sig_d;
        ready_q <= 1'b1;
      end
    end
  end

  assign sig_o       = sig_q;
  assign sig_ready_o = ready_q;

  `BZF_ASSERT(a_sigma_start_alone, start_i |-> stage_q == '0)
  `BZF_ASSERT(a_sigma_known, stage_q[0] |-> !$isunknown({sig_mant_i, sig_exp_i, h_exp_i}))

endmodule
