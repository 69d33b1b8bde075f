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
  // operands, partial products, half sums, product low, product high, delay,
  // shift amount, rounding add low, rounding add high, coarse shift, fine shift
  // and saturation. The amount stage meets the new column exponent on the first
  // row, so its place follows the block exponent pipeline.
  localparam int unsigned NUM_STAGES = 11;
  localparam int unsigned PP_HIGH_W = HIGH_W + MANT_HALF_W + 1;  // signed V half times a mantissa half
  localparam int unsigned PP_LOW_W = LOW_W + MANT_HALF_W;
  localparam int unsigned HALF_LOW_W = LOW_W + RECIP_W;
  localparam int unsigned UPPER_W = Y_W - LOW_W;  // product bits above the low V half
  localparam int unsigned UPPER_LOW_W = UPPER_W / 2;
  localparam int unsigned UPPER_HIGH_W = UPPER_W - UPPER_LOW_W;
  localparam int unsigned BIASED_W = Y_W + 1;
  localparam int unsigned BIAS_LOW_W = BIASED_W / 2;
  localparam int unsigned BIAS_HIGH_W = BIASED_W - BIAS_LOW_W;
  localparam int unsigned COARSE_W = 7;  // amount bits that the two shift stages decode

  typedef logic signed [BIASED_W-1:0] biased_t;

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
  vval_t op_q[CPG][2];  // [column][re, im]
  dmant_t op_mant_q[CPG];  // copied per column for fan-out
  dexp_t op_exp_q;
  logic signed [PP_HIGH_W-1:0] pp_high_high_q[CPG][2];
  logic signed [PP_HIGH_W-1:0] pp_high_low_q[CPG][2];
  logic [PP_LOW_W-1:0] pp_low_high_q[CPG][2];
  logic [PP_LOW_W-1:0] pp_low_low_q[CPG][2];
  dexp_t pp_exp_q;
  logic [UPPER_W-1:0] half_high_q[CPG][2];
  logic [HALF_LOW_W-1:0] half_low_q[CPG][2];
  dexp_t half_exp_q;
  logic [UPPER_HIGH_W-1:0] upper_high_q[CPG][2];
  logic [UPPER_LOW_W-1:0] upper_low_q[CPG][2];
  logic upper_carry_q[CPG][2];
  logic [LOW_W-1:0] prod_low_q[CPG][2];
  dexp_t upper_exp_q;
  yval_t prod_q[CPG][2];
  dexp_t prod_exp_q;
  yval_t delay_q[CPG][2];
  dexp_t delay_exp_q;
  yval_t shift_in_q[CPG][2];
  biased_t round_bit_q[CPG];
  shamt_t amount_q[CPG];
  logic underflow_q[CPG];
  logic [BIAS_LOW_W-1:0] bias_low_q[CPG][2];
  logic [1:0] bias_carry_q[CPG][2];
  logic [BIAS_HIGH_W-1:0] bias_in_high_q[CPG][2];
  logic [BIAS_HIGH_W-1:0] bias_round_high_q[CPG];
  logic bias_sign_q[CPG][2];
  shamt_t bias_amount_q[CPG];
  logic bias_underflow_q[CPG];
  biased_t biased_q[CPG][2];
  shamt_t biased_amount_q[CPG];
  logic biased_underflow_q[CPG];
  biased_t coarse_q[CPG][2];
  logic [2:0] fine_amount_q[CPG];
  logic coarse_underflow_q[CPG];
  cplx18_t mant_q[CPG];

  // OPERANDS
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      op_q[col][0]   <= v_i[col][row_tag_i.row].re;
      op_q[col][1]   <= v_i[col][row_tag_i.row].im;
      op_mant_q[col] <= dm_i[row_tag_i.row];
    end
    op_exp_q <= de_i[row_tag_i.row];
  end

  // PARTIAL PRODUCTS
  // V = high * 2^LOW_W + low and the mantissa likewise in two halves.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic logic signed [HIGH_W-1:0] v_high = op_q[col][part][V_W-1:LOW_W];
        automatic logic [LOW_W-1:0] v_low = op_q[col][part][LOW_W-1:0];
        automatic logic [MANT_HALF_W-1:0] m_high = op_mant_q[col][RECIP_W-1:MANT_HALF_W];
        automatic logic [MANT_HALF_W-1:0] m_low = op_mant_q[col][MANT_HALF_W-1:0];
        pp_high_high_q[col][part] <= PP_HIGH_W'(v_high) * PP_HIGH_W'($signed({1'b0, m_high}));
        pp_high_low_q[col][part]  <= PP_HIGH_W'(v_high) * PP_HIGH_W'($signed({1'b0, m_low}));
        pp_low_high_q[col][part]  <= PP_LOW_W'(v_low) * PP_LOW_W'(m_high);
        pp_low_low_q[col][part]   <= PP_LOW_W'(v_low) * PP_LOW_W'(m_low);
      end
    end
    pp_exp_q <= op_exp_q;
  end

  // HALF SUMS
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        half_high_q[col][part] <= (UPPER_W'(pp_high_high_q[col][part]) << MANT_HALF_W) +
            UPPER_W'(pp_high_low_q[col][part]);
        half_low_q[col][part] <= (HALF_LOW_W'(pp_low_high_q[col][part]) << MANT_HALF_W) +
            HALF_LOW_W'(pp_low_low_q[col][part]);
      end
    end
    half_exp_q <= pp_exp_q;
  end

  // PRODUCT, in two adds
  // The product is half_high * 2^LOW_W + half_low, so only the bits of
  // half_high that land below 2^Y_W are kept. The bits above LOW_W are added
  // low half first, with the carry kept for the next stage.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        logic [UPPER_LOW_W:0]
        low_sum =
            (UPPER_LOW_W + 1)'(half_high_q[col][part][UPPER_LOW_W-1:0]) +
            (UPPER_LOW_W + 1)'(half_low_q[col][part][HALF_LOW_W-1:LOW_W]);
        upper_high_q[col][part]  <= half_high_q[col][part][UPPER_LOW_W+:UPPER_HIGH_W];
        upper_low_q[col][part]   <= low_sum[UPPER_LOW_W-1:0];
        upper_carry_q[col][part] <= low_sum[UPPER_LOW_W];
        prod_low_q[col][part]    <= half_low_q[col][part][LOW_W-1:0];
      end
    end
    upper_exp_q <= half_exp_q;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        logic [UPPER_HIGH_W-1:0]
        upper_high = upper_high_q[col][part] + UPPER_HIGH_W'(upper_carry_q[col][part]);
        prod_q[col][part] <= {upper_high, upper_low_q[col][part], prod_low_q[col][part]};
      end
    end
    prod_exp_q <= upper_exp_q;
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
  // value loses one. The three-input sum is formed low half first, with a
  // carry of up to two into the high half.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic biased_t value = BIASED_W'(shift_in_q[col][part]);
        automatic logic sign = shift_in_q[col][part][Y_W-1];
        automatic
        logic [BIAS_LOW_W+1:0]
        low_sum =
            (BIAS_LOW_W + 2)'(value[BIAS_LOW_W-1:0]) +
            (BIAS_LOW_W + 2)'(round_bit_q[col][BIAS_LOW_W-1:0]) +
            (BIAS_LOW_W + 2)'({BIAS_LOW_W{sign}});
        bias_low_q[col][part]     <= low_sum[BIAS_LOW_W-1:0];
        bias_carry_q[col][part]   <= low_sum[BIAS_LOW_W+1:BIAS_LOW_W];
        bias_in_high_q[col][part] <= value[BIASED_W-1:BIAS_LOW_W];
        bias_sign_q[col][part]    <= sign;
      end
      bias_round_high_q[col] <= round_bit_q[col][BIASED_W-1:BIAS_LOW_W];
      bias_amount_q[col]     <= amount_q[col];
      bias_underflow_q[col]  <= underflow_q[col];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        biased_q[col][part] <= {
          bias_in_high_q[col][part] + bias_round_high_q[col] +
              {BIAS_HIGH_W{bias_sign_q[col][part]}} + BIAS_HIGH_W'(bias_carry_q[col][part]),
          bias_low_q[col][part]
        };
      end
      biased_amount_q[col]    <= bias_amount_q[col];
      biased_underflow_q[col] <= bias_underflow_q[col];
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

  `BZF_ASSERT_INIT(a_sweep_split_fits, SH_W > COARSE_W && HALF_LOW_W - LOW_W <= UPPER_LOW_W)
  `BZF_ASSERT(a_sweep_row_known, row_valid_i |-> !$isunknown(row_tag_i))
  `BZF_ASSERT(a_sweep_out_known, wb_valid_o |-> !$isunknown(wb_tag_o))

endmodule
