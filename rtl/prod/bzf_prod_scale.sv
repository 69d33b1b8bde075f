// Column scales of the weight product: sqrt(P) / sqrt(power) * 2^(15 - e_out) per column.
module bzf_prod_scale
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_prod_pkg::*;
#(
  parameter  int unsigned NBANK  = 4,
  parameter  int unsigned SH_W   = 13,
  localparam int unsigned BANK_W = $clog2(NBANK)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,  // a subband with weights was accepted
  input logic new_subband_i,  // any subband was accepted
  input logic [15:0] target_mant_i,
  input exp_t target_exp_i,
  input exp_t e_out_i,

  // column power requests
  input  logic                          pow_valid_i,
  output logic                          pow_ready_o,
  input  logic        [    RECIP_W-1:0] pow_mant_i,
  input  logic signed [RECIP_EXP_W-1:0] pow_exp_i,
  input  logic        [     BANK_W-1:0] pow_bank_i,

  // reciprocal square roots
  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  input  rcp_resp_t rcp_resp_i,

  // column scales
  output logic                      scale_valid_o,
  output logic        [ BANK_W-1:0] scale_bank_o,
  output logic                      scale_zero_o,
  output logic        [RECIP_W-1:0] scale_mant_o,
  output logic signed [   SH_W-1:0] scale_exp_o
);

  `include "bzf_assert.svh"

  localparam int unsigned MUL_STAGES = 5;
  localparam int unsigned SQRT_STAGES = MUL_STAGES + 5;  // product, length, shift, round, renormalize
  localparam int unsigned TARGET_PROD_W = 16 + RECIP_W;
  localparam tag_t TARGET_TAG = 8'h80;

  typedef logic signed [SH_W-1:0] shift_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic              zero;
    shift_t            exp;
  } col_meta_t;

  // REQUESTS, the target first
  logic target_pending_q;
  logic sqrt_ready_q;  // sqrt(P) is formed for this subband
  logic target_resp;
  logic col_resp;

  assign rcp_valid_o = target_pending_q || (pow_valid_i && sqrt_ready_q);
  assign pow_ready_o = rcp_ready_i && !target_pending_q && sqrt_ready_q;
  assign target_resp = rcp_resp_valid_i && (rcp_resp_i.tag == TARGET_TAG);
  assign col_resp = rcp_resp_valid_i && (rcp_resp_i.tag != TARGET_TAG);

  always_comb begin
    rcp_o = '0;
    rcp_o.op = RCP_RSQRT;
    if (target_pending_q) begin
      rcp_o.mant = (RECIP_W + 1)'(target_mant_i);
      rcp_o.exp  = RECIP_EXP_W'(target_exp_i);
      rcp_o.tag  = TARGET_TAG;
    end else begin
      rcp_o.mant = (RECIP_W + 1)'(pow_mant_i);
      rcp_o.exp  = pow_exp_i;
      rcp_o.tag  = tag_t'(pow_bank_i);
    end
  end

  // SQRT(P)
  // sqrt(P) = P / sqrt(P), rounded to an 18-bit mantissa. The operands are held from the
  // response until the next subband, so the stages only count.
  logic   [  SQRT_STAGES-1:0] sqrt_stage_q;
  logic   [      RECIP_W-1:0] target_resp_mant_q;
  shift_t                     target_resp_exp_q;
  logic                       target_resp_err_q;
  logic   [TARGET_PROD_W-1:0] target_prod;
  logic   [TARGET_PROD_W-1:0] sqrt_prod_q;
  logic   [        LEN_W-1:0] sqrt_drop_q;
  shift_t                     sqrt_exp_q;
  logic   [        RECIP_W:0] sqrt_twice_q;
  shift_t                     sqrt_twice_exp_q;
  logic   [        RECIP_W:0] sqrt_rounded;
  logic   [        RECIP_W:0] sqrt_rounded_q;
  shift_t                     sqrt_rounded_exp_q;
  logic   [      RECIP_W-1:0] sqrt_mant_q;
  shift_t                     sqrt_shift_q;
  logic                       sqrt_zero_q;
  logic   [        LEN_W-1:0] sqrt_length;

  bzf_prod_mul #(
      .A_W      (16),
      .B_W      (RECIP_W),
      .ROW_STAGE(1'b1)
  ) u_target_mul (
    .clk_i (clk_i),
    .en_i  (1'b1),
    .a_i   (target_mant_i),
    .b_i   (target_resp_mant_q),
    .prod_o(target_prod)
  );

  assign sqrt_length  = bit_length(ACC_W'(sqrt_prod_q));
  assign sqrt_rounded = (RECIP_W + 1)'(((RECIP_W + 2)'(sqrt_twice_q) + (RECIP_W + 2)'(1)) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_pending_q   <= 1'b0;
      sqrt_ready_q       <= 1'b0;
      sqrt_stage_q       <= '0;
      target_resp_mant_q <= '0;
      target_resp_exp_q  <= '0;
      target_resp_err_q  <= 1'b0;
      sqrt_prod_q        <= '0;
      sqrt_drop_q        <= '0;
      sqrt_exp_q         <= '0;
      sqrt_twice_q       <= '0;
      sqrt_twice_exp_q   <= '0;
      sqrt_rounded_q     <= '0;
      sqrt_rounded_exp_q <= '0;
      sqrt_mant_q        <= '0;
      sqrt_shift_q       <= '0;
      sqrt_zero_q        <= 1'b0;
    end else begin
      if (start_i) begin
        target_pending_q <= 1'b1;
      end else if (target_pending_q && rcp_ready_i) begin
        target_pending_q <= 1'b0;
      end
      sqrt_stage_q <= {sqrt_stage_q[SQRT_STAGES-2:0], target_resp};
      if (new_subband_i) begin
        sqrt_ready_q <= 1'b0;
      end else if (sqrt_stage_q[SQRT_STAGES-1]) begin
        sqrt_ready_q <= 1'b1;
      end

      if (target_resp) begin
        target_resp_mant_q <= rcp_resp_i.mant;
        target_resp_exp_q  <= SH_W'(rcp_resp_i.exp);
        target_resp_err_q  <= rcp_resp_i.err;
      end
      if (sqrt_stage_q[MUL_STAGES]) begin
        sqrt_prod_q <= target_prod;
        sqrt_exp_q  <= SH_W'(target_exp_i) + target_resp_exp_q + SH_W'(RECIP_W) +
                       SH_W'(IN_W - 1) - SH_W'(e_out_i);
        sqrt_zero_q <= target_resp_err_q;
      end
      if (sqrt_stage_q[MUL_STAGES+1]) begin
        sqrt_drop_q <= (sqrt_length > LEN_W'(RECIP_W)) ? sqrt_length - LEN_W'(RECIP_W) : '0;
      end
      if (sqrt_stage_q[MUL_STAGES+2]) begin
        sqrt_twice_q     <= (sqrt_drop_q == '0) ? (RECIP_W + 1)'({sqrt_prod_q, 1'b0}) :
                                                  (RECIP_W + 1)'(sqrt_prod_q >> (sqrt_drop_q - LEN_W'(1)));
        sqrt_twice_exp_q <= sqrt_exp_q + SH_W'(sqrt_drop_q);
      end
      if (sqrt_stage_q[MUL_STAGES+3]) begin
        sqrt_rounded_q <= sqrt_rounded;
        sqrt_rounded_exp_q <= sqrt_twice_exp_q;
      end
      if (sqrt_stage_q[MUL_STAGES+4]) begin
        sqrt_mant_q  <= sqrt_rounded_q[RECIP_W] ? RECIP_W'(1 << (RECIP_W - 1)) :
                                                  RECIP_W'(sqrt_rounded_q);
        sqrt_shift_q <= sqrt_rounded_exp_q + SH_W'(sqrt_rounded_q[RECIP_W]);
      end
    end
  end

  // COLUMN SCALES
  // scale = rnd(1/sqrt(power) * sqrt(P) * 2^-RECIP_W). The product of two RECIP_W-bit
  // mantissas rounds to at most 2^RECIP_W - 2, so the scale never needs renormalizing.
  col_meta_t                 col_meta_q      [MUL_STAGES+1];
  col_meta_t                 round_meta_q;
  logic      [    RECIP_W:0] col_rounded_q;
  logic      [  RECIP_W-1:0] col_resp_mant_q;
  // Bits below the half step cannot change an unsigned round half up.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [2*RECIP_W-1:0] col_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    RECIP_W:0] col_rounded;

  bzf_prod_mul #(
      .A_W      (RECIP_W),
      .B_W      (RECIP_W),
      .ROW_STAGE(1'b1)
  ) u_col_mul (
    .clk_i (clk_i),
    .en_i  (1'b1),
    .a_i   (sqrt_mant_q),
    .b_i   (col_resp_mant_q),
    .prod_o(col_prod)
  );

  assign col_rounded = (RECIP_W + 1)'(((RECIP_W + 2)'(col_prod[2*RECIP_W-1:RECIP_W-1]) +
                                        (RECIP_W + 2)'(1)) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage <= MUL_STAGES; stage++) begin
        col_meta_q[stage] <= '0;
      end
      col_resp_mant_q <= '0;
      round_meta_q    <= '0;
      col_rounded_q   <= '0;
      scale_valid_o   <= 1'b0;
      scale_bank_o    <= '0;
      scale_zero_o    <= 1'b0;
      scale_mant_o    <= '0;
      scale_exp_o     <= '0;
    end else begin
      col_meta_q[0].valid <= col_resp;
      if (col_resp) begin
        col_meta_q[0].bank <= rcp_resp_i.tag[BANK_W-1:0];
        col_meta_q[0].zero <= rcp_resp_i.err || sqrt_zero_q;
        col_meta_q[0].exp  <= SH_W'(rcp_resp_i.exp) + sqrt_shift_q;
        col_resp_mant_q    <= rcp_resp_i.mant;
      end
      for (int unsigned stage = 1; stage <= MUL_STAGES; stage++) begin
        col_meta_q[stage] <= col_meta_q[stage-1];
      end

      round_meta_q <= col_meta_q[MUL_STAGES];
      if (col_meta_q[MUL_STAGES].valid) begin
        col_rounded_q <= col_rounded;
      end

      scale_valid_o <= round_meta_q.valid;
      if (round_meta_q.valid) begin
        scale_bank_o <= round_meta_q.bank;
        scale_zero_o <= round_meta_q.zero;
        scale_mant_o <= RECIP_W'(col_rounded_q);
        scale_exp_o  <= round_meta_q.exp;
      end
    end
  end

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_scale_rcp, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT(a_scale_target_first, col_resp |-> !target_pending_q && sqrt_ready_q)
  `BZF_ASSERT(a_scale_one_target, target_resp |-> !sqrt_ready_q && (sqrt_stage_q == '0))
  `BZF_ASSERT(a_scale_fits, round_meta_q.valid |-> !col_rounded_q[RECIP_W])

endmodule
