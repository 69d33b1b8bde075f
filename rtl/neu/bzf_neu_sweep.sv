// Sweep of V by rows into the rounded mantissas of the next X.
module bzf_neu_sweep
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_neu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ROW IN
  input logic       row_valid_i,
  input sweep_tag_t row_tag_i,
  input cplxv_t     v_i        [      CPG][NUM_LAYER],
  input dmant_t     dm_i       [NUM_LAYER],
  input dexp_t      de_i       [NUM_LAYER],
  input shamt_t     base_i     [      CPG],             // xe_new - xe_old per column

  // WRITE BACK
  output logic       wb_valid_o,
  output sweep_tag_t wb_tag_o,
  output cplx18_t    wb_mant_o [CPG]
);

  `include "bzf_assert.svh"

  // STAGES
  // operands with coded mantissa digits, carry-save product, product in three
  // carry steps, delay, shift amount, rounding add in three steps, coarse
  // shift, fine shift and saturation. The amount stage meets the new column
  // exponent on the first row, so its place follows the block exponent
  // pipeline.
  localparam int unsigned NUM_STAGES = 12;
  localparam int unsigned CHUNK_W = (Y_W + 2) / 3;  // carry steps of the product
  localparam int unsigned TOP_W = Y_W - 2 * CHUNK_W;
  localparam int unsigned BIASED_W = Y_W + 1;
  localparam int unsigned BIAS_STEP_W = (BIASED_W + 2) / 3;  // steps of the rounding add
  localparam int unsigned BIAS_TOP_W = BIASED_W - 2 * BIAS_STEP_W;
  localparam int unsigned COARSE_W = 7;  // amount bits that the two shift stages decode

  typedef logic signed [BIASED_W-1:0] biased_t;
  typedef logic [BIAS_STEP_W+1:0] bias_sum_t;  // one step of the rounding add, carry on top

  // One step of the rounding add: a slice of the value, of the rounding bit
  // and of the all-ones word of a negative value, and the carry of the step
  // below.
  function automatic bias_sum_t bias_step(
      logic [BIAS_STEP_W-1:0] value, logic [BIAS_STEP_W-1:0] round, logic sign, logic [1:0] carry);
    return bias_sum_t'(value) + bias_sum_t'(round) + bias_sum_t'({BIAS_STEP_W{sign}}) +
        bias_sum_t'(carry);
  endfunction

  function automatic logic signed [MANT_W-1:0] saturate(biased_t shifted, logic underflow);
    biased_t limit;
    limit = BIASED_W'((1 << (MANT_W - 1)) - 1);
    if (underflow) begin
      return '0;
    end
    if (shifted > limit) begin
      return MANT_W'(limit);
    end
    if (shifted < -limit) begin
      return MANT_W'(-limit);
    end
    return MANT_W'(shifted);
  endfunction

  // TAG PIPELINE
  logic       [NUM_STAGES:1] valid_q;
  sweep_tag_t                tag_q   [NUM_STAGES:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned stage = 1; stage <= NUM_STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      valid_q  <= {valid_q[NUM_STAGES-1:1], row_valid_i};
      tag_q[1] <= row_tag_i;
      for (int unsigned stage = 2; stage <= NUM_STAGES; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign wb_valid_o = valid_q[NUM_STAGES];
  assign wb_tag_o   = tag_q[NUM_STAGES];

  // DATAPATH
  typedef logic [Y_W-1:0] yword_t;

  vval_t                                   op_q              [CPG] [2];  // [column][re, im]
  (* keep *)mant_digits_t                            op_digits_q       [CPG] [2];  // one copy per multiplier
  dexp_t                                   op_exp_q;
  yword_t                                  mul_sum           [CPG] [2];
  yword_t                                  mul_carry         [CPG] [2];
  yword_t                                  save_sum_q        [CPG] [2];
  yword_t                                  save_carry_q      [CPG] [2];
  dexp_t                                   save_exp_q;
  logic         [             CHUNK_W-1:0] step1_low_q       [CPG] [2];
  logic                                    step1_carry_q     [CPG] [2];
  logic         [         Y_W-CHUNK_W-1:0] step1_sum_q       [CPG] [2];
  logic         [         Y_W-CHUNK_W-1:0] step1_save_q      [CPG] [2];
  dexp_t                                   step1_exp_q;
  logic         [           2*CHUNK_W-1:0] step2_low_q       [CPG] [2];
  logic                                    step2_carry_q     [CPG] [2];
  logic         [               TOP_W-1:0] step2_sum_q       [CPG] [2];
  logic         [               TOP_W-1:0] step2_save_q      [CPG] [2];
  dexp_t                                   step2_exp_q;
  yval_t                                   prod_q            [CPG] [2];
  dexp_t                                   prod_exp_q;
  yval_t                                   delay_q           [CPG] [2];
  dexp_t                                   delay_exp_q;
  yval_t                                   shift_in_q        [CPG] [2];
  biased_t                                 round_bit_q       [CPG];
  shamt_t                                  amount_q          [CPG];
  logic                                    underflow_q       [CPG];
  logic         [         BIAS_STEP_W-1:0] bias1_done_q      [CPG] [2];
  logic         [                     1:0] bias1_carry_q     [CPG] [2];
  logic         [BIASED_W-BIAS_STEP_W-1:0] bias1_value_q     [CPG] [2];
  logic         [BIASED_W-BIAS_STEP_W-1:0] bias1_round_q     [CPG];
  logic                                    bias1_sign_q      [CPG] [2];
  shamt_t                                  bias1_amount_q    [CPG];
  logic                                    bias1_underflow_q [CPG];
  logic         [       2*BIAS_STEP_W-1:0] bias2_done_q      [CPG] [2];
  logic         [                     1:0] bias2_carry_q     [CPG] [2];
  logic         [          BIAS_TOP_W-1:0] bias2_value_q     [CPG] [2];
  logic         [          BIAS_TOP_W-1:0] bias2_round_q     [CPG];
  logic                                    bias2_sign_q      [CPG] [2];
  shamt_t                                  bias2_amount_q    [CPG];
  logic                                    bias2_underflow_q [CPG];
  biased_t                                 biased_q          [CPG] [2];
  shamt_t                                  biased_amount_q   [CPG];
  logic                                    biased_underflow_q[CPG];
  biased_t                                 coarse_q          [CPG] [2];
  logic         [                     2:0] fine_amount_q     [CPG];
  logic                                    coarse_underflow_q[CPG];
  cplx18_t                                 mant_q            [CPG];

  // OPERANDS
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      op_q[col][0] <= v_i[col][row_tag_i.row].re;
      op_q[col][1] <= v_i[col][row_tag_i.row].im;
      op_digits_q[col][0] <= mant_digits(dm_i[row_tag_i.row]);
      op_digits_q[col][1] <= mant_digits(dm_i[row_tag_i.row]);
    end
    op_exp_q <= de_i[row_tag_i.row];
  end

  // CARRY-SAVE PRODUCT
  for (genvar col = 0; col < CPG; col++) begin : g_col
    for (genvar part = 0; part < 2; part++) begin : g_part
      bzf_neu_mul #(
          .A_W  (V_W),
          .OUT_W(Y_W)
      ) u_mul (
        .a_i     (op_q[col][part]),
        .digits_i(op_digits_q[col][part]),
        .sum_o   (mul_sum[col][part]),
        .carry_o (mul_carry[col][part])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    save_sum_q   <= mul_sum;
    save_carry_q <= mul_carry;
    save_exp_q   <= op_exp_q;
  end

  // PRODUCT, in three carry steps
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        logic [CHUNK_W:0]
        low = (CHUNK_W + 1)'(save_sum_q[col][part][CHUNK_W-1:0]) +
            (CHUNK_W + 1)'(save_carry_q[col][part][CHUNK_W-1:0]);
        step1_low_q[col][part]   <= low[CHUNK_W-1:0];
        step1_carry_q[col][part] <= low[CHUNK_W];
        step1_sum_q[col][part]   <= save_sum_q[col][part][Y_W-1:CHUNK_W];
        step1_save_q[col][part]  <= save_carry_q[col][part][Y_W-1:CHUNK_W];
      end
    end
    step1_exp_q <= save_exp_q;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        logic [CHUNK_W:0]
        middle =
            (CHUNK_W + 1)'(step1_sum_q[col][part][CHUNK_W-1:0]) +
            (CHUNK_W + 1)'(step1_save_q[col][part][CHUNK_W-1:0]) +
            (CHUNK_W + 1)'(step1_carry_q[col][part]);
        step2_low_q[col][part]   <= {middle[CHUNK_W-1:0], step1_low_q[col][part]};
        step2_carry_q[col][part] <= middle[CHUNK_W];
        step2_sum_q[col][part]   <= step1_sum_q[col][part][Y_W-CHUNK_W-1:CHUNK_W];
        step2_save_q[col][part]  <= step1_save_q[col][part][Y_W-CHUNK_W-1:CHUNK_W];
      end
    end
    step2_exp_q <= step1_exp_q;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        logic [TOP_W-1:0]
        top = step2_sum_q[col][part] + step2_save_q[col][part] + TOP_W'(step2_carry_q[col][part]);
        prod_q[col][part] <= {top, step2_low_q[col][part]};
      end
    end
    prod_exp_q <= step2_exp_q;
  end

  // DELAY, so that the first row meets the new column exponent
  always_ff @(posedge clk_i) begin
    delay_q     <= prod_q;
    delay_exp_q <= prod_exp_q;
  end

  // SHIFT AMOUNT AND ROUNDING BIT
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      automatic shamt_t amount = base_i[col] - SH_W'(delay_exp_q);
      amount_q[col]    <= amount;
      underflow_q[col] <= amount >= $signed(SH_W'(Y_W));
      round_bit_q[col] <= BIASED_W'(1) <<< (amount - 1);
    end
    shift_in_q <= delay_q;
  end

  // ROUNDING ADD
  // Nearest, ties away from zero: the rounding bit is added and a negative
  // value loses one, as a third word of all ones. The three-word sum takes
  // three steps of a third of the width each, with a carry of up to two.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic biased_t value = BIASED_W'(shift_in_q[col][part]);
        automatic logic sign = shift_in_q[col][part][Y_W-1];
        automatic
        bias_sum_t
        low = bias_step(
            value[BIAS_STEP_W-1:0], round_bit_q[col][BIAS_STEP_W-1:0], sign, 2'd0
        );
        bias1_done_q[col][part]  <= low[BIAS_STEP_W-1:0];
        bias1_carry_q[col][part] <= low[BIAS_STEP_W+1:BIAS_STEP_W];
        bias1_value_q[col][part] <= value[BIASED_W-1:BIAS_STEP_W];
        bias1_sign_q[col][part]  <= sign;
      end
      bias1_round_q[col]     <= round_bit_q[col][BIASED_W-1:BIAS_STEP_W];
      bias1_amount_q[col]    <= amount_q[col];
      bias1_underflow_q[col] <= underflow_q[col];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        bias_sum_t
        middle = bias_step(
            bias1_value_q[col][part][BIAS_STEP_W-1:0],
            bias1_round_q[col][BIAS_STEP_W-1:0],
            bias1_sign_q[col][part],
            bias1_carry_q[col][part]
        );
        bias2_done_q[col][part]  <= {middle[BIAS_STEP_W-1:0], bias1_done_q[col][part]};
        bias2_carry_q[col][part] <= middle[BIAS_STEP_W+1:BIAS_STEP_W];
        bias2_value_q[col][part] <= bias1_value_q[col][part][BIASED_W-BIAS_STEP_W-1:BIAS_STEP_W];
        bias2_sign_q[col][part]  <= bias1_sign_q[col][part];
      end
      bias2_round_q[col]     <= bias1_round_q[col][BIASED_W-BIAS_STEP_W-1:BIAS_STEP_W];
      bias2_amount_q[col]    <= bias1_amount_q[col];
      bias2_underflow_q[col] <= bias1_underflow_q[col];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        // The top step keeps its low BIAS_TOP_W bits, which a sign word of
        // BIAS_STEP_W ones leaves as the narrower sum would.
        biased_q[col][part] <= {
          BIAS_TOP_W'(bias_step(
              BIAS_STEP_W'(bias2_value_q[col][part]),
              BIAS_STEP_W'(bias2_round_q[col]),
              bias2_sign_q[col][part],
              bias2_carry_q[col][part]
          )),
          bias2_done_q[col][part]
        };
      end
      biased_amount_q[col]    <= bias2_amount_q[col];
      biased_underflow_q[col] <= bias2_underflow_q[col];
    end
  end

  // SHIFT AND SATURATION
  // The amount is taken as unsigned, as a shift operator does. Multiples of
  // eight go first, and any amount of 2^COARSE_W or more leaves the sign alone.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      automatic logic [SH_W-1:0] amount = biased_amount_q[col];
      for (int unsigned part = 0; part < 2; part++) begin
        if (amount[SH_W-1:COARSE_W] != '0) begin
          coarse_q[col][part] <= {BIASED_W{biased_q[col][part][BIASED_W-1]}};
        end else begin
          coarse_q[col][part] <= biased_q[col][part] >>> {amount[COARSE_W-1:3], 3'b000};
        end
      end
      fine_amount_q[col]      <= amount[2:0];
      coarse_underflow_q[col] <= biased_underflow_q[col];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      mant_q[col].re <= saturate(coarse_q[col][0] >>> fine_amount_q[col], coarse_underflow_q[col]);
      mant_q[col].im <= saturate(coarse_q[col][1] >>> fine_amount_q[col], coarse_underflow_q[col]);
    end
  end

  assign wb_mant_o = mant_q;

  `BZF_ASSERT_INIT(a_sweep_split_fits, SH_W > COARSE_W && TOP_W > 0 && BIAS_TOP_W <= BIAS_STEP_W)
  `BZF_ASSERT(a_sweep_row_known, row_valid_i |-> !$isunknown(row_tag_i))
  `BZF_ASSERT(a_sweep_out_known, wb_valid_o |-> !$isunknown(wb_tag_o))

endmodule
