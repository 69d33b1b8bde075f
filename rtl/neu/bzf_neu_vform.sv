// V = delta - E X of one column group, from a lane result or the X_1 fill.
module bzf_neu_vform
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_neu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LANE RESULTS
  input  logic          lane_valid_i,
  output logic          lane_ready_o,
  input  arr_lane_res_t lane_i,

  // X_1 FILL
  input  logic    live_i,
  input  logic    fill_allowed_i,                        // reciprocals in, subband running
  input  logic    fill_pending_i,                        // a group still needs its X_1
  input  grp_t    fill_grp_i,
  output logic    fill_start_o,
  input  cplx18_t e_i           [NUM_LAYER][NUM_LAYER],  // conj(E)
  input  dmant_t  dm_i          [NUM_LAYER],
  input  dexp_t   de_i          [NUM_LAYER],
  input  xexp_t   xe_i          [NUM_LAYER],

  // V AND ITS SWEEP
  output cplxv_t     v_o          [CPG][NUM_LAYER],
  output logic       v_start_o,                      // V is written at the end of this cycle
  output grp_t       v_grp_o,
  output step_t      v_step_o,
  output logic       sweep_valid_o,
  output sweep_tag_t sweep_tag_o
);

  `include "bzf_assert.svh"

  // The fill registers its operands, then the carry-save product, then the
  // product in two adds, and writes the row of the raw register after that.
  localparam int unsigned FILL_STAGES = 4;
  localparam int unsigned FILL_W = MANT_W + RECIP_W;  // E times a D^-1 mantissa
  localparam int unsigned FILL_LOW_W = FILL_W / 2;

  cplxv_t raw_q[CPG][NUM_LAYER];  // [column in group][row]
  vval_t delta_q[CPG];  // delta term of each column
  vval_t lane_delta_q[NUM_LAYER];  // delta term by column for lane results
  logic [NUM_LAYER-1:0] diag_hit_q[CPG];  // rows that take the delta term, one-hot
  grp_t raw_grp_q;
  step_t raw_step_q;
  logic fill_active_q;
  logic [LAYER_W-1:0] fill_row_q;
  logic [FILL_STAGES:1] fill_valid_q;  // fill row in each stage, operands first
  logic [FILL_STAGES:1] fill_last_q;
  logic [LAYER_W-1:0] fill_stage_row_q[FILL_STAGES:1];
  logic signed [MANT_W-1:0] fill_entry_q[CPG][2];  // [column][re, im]
  (* keep *) mant_digits_t fill_digits_q[CPG][2];  // one copy per multiplier
  logic [FILL_W-1:0] fill_mul_sum[CPG][2];
  logic [FILL_W-1:0] fill_mul_carry[CPG][2];
  logic [FILL_W-1:0] fill_save_sum_q[CPG][2];
  logic [FILL_W-1:0] fill_save_carry_q[CPG][2];
  logic [FILL_LOW_W-1:0] fill_low_q[CPG][2];
  logic fill_low_carry_q[CPG][2];
  logic [FILL_W-FILL_LOW_W-1:0] fill_high_sum_q[CPG][2];
  logic [FILL_W-FILL_LOW_W-1:0] fill_high_carry_q[CPG][2];
  vval_t fill_sum_q[CPG][2];
  logic raw_done_q;  // raw complete, low halves of V formed
  logic v_high_q;  // high halves formed, V written whole
  logic borrow_q[CPG][NUM_LAYER][2];  // [column][row][re, im]
  logic [LOW_W-1:0] v_low_q[CPG][NUM_LAYER][2];
  cplxv_t v_q[CPG][NUM_LAYER];
  grp_t v_grp_q;
  step_t v_step_q;  // step whose X the V register produces
  logic sweep_active_q;
  logic [LAYER_W-1:0] sweep_row_q;
  logic v_free;
  logic capture;
  logic raw_done;
  grp_t lane_grp;
  step_t lane_step;

  // CAPTURE AND FILL
  // A group may be captured while the sweep reads row K-3, because V is written
  // only at the end of the second cycle after, once row K-1 has been read.
  assign v_free = !fill_active_q && (fill_valid_q == '0) && !raw_done_q && !v_high_q &&
                  (!sweep_active_q || (sweep_row_q >= LAYER_W'(NUM_LAYER - 3)));
  assign lane_ready_o = live_i && v_free;
  assign capture = lane_valid_i && lane_ready_o;
  assign lane_grp = lane_i.tag[GRP_W-1:0];
  assign lane_step = lane_i.tag[7:5];
  assign fill_start_o = fill_allowed_i && fill_pending_i && v_free && !lane_valid_i;
  assign raw_done = capture || (fill_valid_q[FILL_STAGES] && fill_last_q[FILL_STAGES]);

  // The raw register holds E X (or E D^-1 for X_1) and V = delta - raw is formed
  // a cycle later, so no arithmetic sits behind the lane port.
  always_ff @(posedge clk_i) begin
    if (capture) begin
      for (int unsigned col = 0; col < CPG; col++) begin
        automatic logic [LAYER_W-1:0] column = LAYER_W'(32'(lane_grp) * CPG + col);
        automatic vval_t delta = '0;
        // The group is decoded, so the read of lane_delta_q has a constant index.
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (lane_grp == grp_t'(group)) begin
            delta = lane_delta_q[group*CPG+col];
          end
        end
        delta_q[col] <= delta;
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          diag_hit_q[col][row] <= (LAYER_W'(row) == column);
        end
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          raw_q[col][row].re <= vval_t'(lane_i.sums[col*NUM_LAYER+row].re);
          raw_q[col][row].im <= vval_t'(lane_i.sums[col*NUM_LAYER+row].im);
        end
      end
    end else begin
      if (fill_start_o) begin
        for (int unsigned col = 0; col < CPG; col++) begin
          automatic logic [LAYER_W-1:0] column = LAYER_W'(32'(fill_grp_i) * CPG + col);
          delta_q[col] <= vval_t'(1) <<< (-de_i[column]);
          for (int unsigned row = 0; row < NUM_LAYER; row++) begin
            diag_hit_q[col][row] <= (LAYER_W'(row) == column);
          end
        end
      end
      if (fill_valid_q[FILL_STAGES]) begin
        for (int unsigned col = 0; col < CPG; col++) begin
          raw_q[col][fill_stage_row_q[FILL_STAGES]].re <= fill_sum_q[col][0];
          raw_q[col][fill_stage_row_q[FILL_STAGES]].im <= fill_sum_q[col][1];
        end
      end
    end
  end

  // The delta term of every column is formed a cycle ahead from its exponent,
  // so that only a select sits between the lane port and delta_q. An exponent
  // changes long before a lane result of its column can come back.
  always_ff @(posedge clk_i) begin
    for (int unsigned column = 0; column < NUM_LAYER; column++) begin
      lane_delta_q[column] <= '0;
      if (xe_i[column] <= 0 && xe_i[column] > -xexp_t'(V_W - 1)) begin
        lane_delta_q[column] <= vval_t'(1) <<< (-xe_i[column]);
      end
    end
  end

  // FILL OPERANDS AND PRODUCTS
  // E[row][col] times the D^-1 mantissa of the column, with the mantissa
  // digits coded ahead of their register. The imaginary part is read as
  // stored, conjugated, and its digits code -mant instead, so that no carry
  // chain follows the row select.
  function automatic mant_digits_t negate_digits(mant_digits_t digits);
    mant_digits_t negated;
    negated = digits;
    for (int unsigned digit = 0; digit < MANT_DIGITS; digit++) begin
      negated[digit].negative = !digits[digit].negative;
    end
    return negated;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      automatic logic [LAYER_W-1:0] column = LAYER_W'(32'(raw_grp_q) * CPG + col);
      fill_entry_q[col][0]  <= e_i[fill_row_q][column].re;
      fill_entry_q[col][1]  <= e_i[fill_row_q][column].im;
      fill_digits_q[col][0] <= mant_digits(dm_i[column]);
      fill_digits_q[col][1] <= negate_digits(mant_digits(dm_i[column]));
    end
  end

  for (genvar col = 0; col < CPG; col++) begin : g_col
    for (genvar part = 0; part < 2; part++) begin : g_part
      bzf_neu_mul #(
          .A_W  (MANT_W),
          .OUT_W(FILL_W)
      ) u_mul (
        .a_i     (fill_entry_q[col][part]),
        .digits_i(fill_digits_q[col][part]),
        .sum_o   (fill_mul_sum[col][part]),
        .carry_o (fill_mul_carry[col][part])
      );
    end
  end

  // The product is added low half first, with the carry kept for the high half.
  always_ff @(posedge clk_i) begin
    fill_save_sum_q   <= fill_mul_sum;
    fill_save_carry_q <= fill_mul_carry;
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        automatic
        logic [FILL_LOW_W:0]
        low =
            (FILL_LOW_W + 1)'(fill_save_sum_q[col][part][FILL_LOW_W-1:0]) +
            (FILL_LOW_W + 1)'(fill_save_carry_q[col][part][FILL_LOW_W-1:0]);
        fill_low_q[col][part] <= low[FILL_LOW_W-1:0];
        fill_low_carry_q[col][part] <= low[FILL_LOW_W];
        fill_high_sum_q[col][part] <= fill_save_sum_q[col][part][FILL_W-1:FILL_LOW_W];
        fill_high_carry_q[col][part] <= fill_save_carry_q[col][part][FILL_W-1:FILL_LOW_W];
        fill_sum_q[col][part] <= vval_t'($signed(
            {
              fill_high_sum_q[col][part] + fill_high_carry_q[col][part] +
              (FILL_W - FILL_LOW_W)'(fill_low_carry_q[col][part]),
              fill_low_q[col][part]
            }
        ));
      end
    end
  end

  // V = delta * 2^-xe - (E X), exponent xe of the X column read. The subtraction
  // takes two cycles, low halves first, to keep its borrow chain short, and V is
  // written whole in the second.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned row = 0; row < NUM_LAYER; row++) begin
        automatic vval_t delta = diag_hit_q[col][row] ? delta_q[col] : '0;
        automatic logic [LOW_W:0] low_re;
        automatic logic [LOW_W:0] low_im;
        low_re = {1'b0, delta[LOW_W-1:0]} - {1'b0, raw_q[col][row].re[LOW_W-1:0]};
        low_im = -{1'b0, raw_q[col][row].im[LOW_W-1:0]};
        if (raw_done_q) begin
          v_low_q[col][row][0]  <= low_re[LOW_W-1:0];
          v_low_q[col][row][1]  <= low_im[LOW_W-1:0];
          borrow_q[col][row][0] <= low_re[LOW_W];
          borrow_q[col][row][1] <= low_im[LOW_W];
        end
        if (v_high_q) begin
          v_q[col][row].re <= {
            delta[V_W-1:LOW_W] - raw_q[col][row].re[V_W-1:LOW_W] - HIGH_W'(borrow_q[col][row][0]),
            v_low_q[col][row][0]
          };
          v_q[col][row].im <= {
            -raw_q[col][row].im[V_W-1:LOW_W] - HIGH_W'(borrow_q[col][row][1]), v_low_q[col][row][1]
          };
        end
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_row_q    <= '0;
      fill_valid_q  <= '0;
      fill_last_q   <= '0;
      for (int unsigned stage = 1; stage <= FILL_STAGES; stage++) begin
        fill_stage_row_q[stage] <= '0;
      end
      raw_grp_q      <= '0;
      raw_step_q     <= '0;
      raw_done_q     <= 1'b0;
      v_high_q       <= 1'b0;
      v_grp_q        <= '0;
      v_step_q       <= '0;
      sweep_active_q <= 1'b0;
      sweep_row_q    <= '0;
    end else begin
      if (capture) begin
        raw_grp_q  <= lane_grp;
        raw_step_q <= lane_step;
      end else if (fill_start_o) begin
        fill_active_q <= 1'b1;
        fill_row_q    <= '0;
        raw_grp_q     <= fill_grp_i;
        raw_step_q    <= step_t'(1);
      end
      if (fill_active_q) begin
        fill_row_q <= fill_row_q + LAYER_W'(1);
        if (fill_row_q == LAYER_W'(NUM_LAYER - 1)) begin
          fill_active_q <= 1'b0;
        end
      end
      fill_valid_q        <= {fill_valid_q[FILL_STAGES-1:1], fill_active_q};
      fill_last_q         <= {fill_last_q[FILL_STAGES-1:1], fill_row_q == LAYER_W'(NUM_LAYER - 1)};
      fill_stage_row_q[1] <= fill_row_q;
      for (int unsigned stage = 2; stage <= FILL_STAGES; stage++) begin
        fill_stage_row_q[stage] <= fill_stage_row_q[stage-1];
      end

      raw_done_q <= raw_done;
      v_high_q   <= raw_done_q;
      if (v_high_q) begin
        v_grp_q        <= raw_grp_q;
        v_step_q       <= raw_step_q;
        sweep_active_q <= 1'b1;
        sweep_row_q    <= '0;
      end else if (sweep_active_q) begin
        sweep_row_q <= sweep_row_q + LAYER_W'(1);
        if (sweep_row_q == LAYER_W'(NUM_LAYER - 1)) begin
          sweep_active_q <= 1'b0;
        end
      end
    end
  end

  assign v_o = v_q;
  assign v_start_o = v_high_q;
  assign v_grp_o = v_grp_q;
  assign v_step_o = v_step_q;
  assign sweep_valid_o = sweep_active_q;
  assign sweep_tag_o = '{
          last: sweep_row_q == LAYER_W'(NUM_LAYER - 1),
          row: sweep_row_q,
          grp: v_grp_q,
          step: v_step_q
      };

  `BZF_ASSERT(a_vform_no_fill_overlap, !(capture && (fill_active_q || (fill_valid_q != '0))))
  `BZF_ASSERT(a_vform_lane_known, capture |-> !$isunknown(lane_i.tag))
  `BZF_ASSERT(a_vform_lane_hold, lane_valid_i && !lane_ready_o |=> lane_valid_i)
  `BZF_ASSERT(a_vform_one_source, !(capture && fill_start_o))
  `BZF_COVER(c_vform_capture_in_sweep, capture && sweep_active_q)

  for (genvar col = 0; col < CPG; col++) begin : g_diag_check
    `BZF_ASSERT(a_vform_diag_onehot, raw_done_q || v_high_q |-> $onehot(diag_hit_q[col]))
  end

endmodule
