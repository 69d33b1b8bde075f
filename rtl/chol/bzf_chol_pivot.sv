// Pivots of one subband, their singular check and reciprocals refined by a Newton step.
module bzf_chol_pivot
  import bzf_pkg::*;
  import bzf_chol_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter  int unsigned D_W   = 32,
  parameter  int unsigned RM_W  = 33,
  localparam int unsigned IDX_W = LAYER_W
) (
  input logic clk_i,
  input logic rst_ni,

  // d_0 from the MAC, then P_j = A'_jj - sum_{k<j-1} U_jk conj(L_jk) and U_{j,j-1}
  input logic                     first_valid_i,
  input logic                     partial_valid_i,
  input logic signed [   D_W-1:0] pivot_i,
  input logic signed [MANT_W-1:0] pivot_diag_i,
  input logic                     u_valid_i,
  input logic signed [   D_W-1:0] u_re_i,
  input logic signed [   D_W-1:0] u_im_i,

  output logic      rcp_valid_o,
  input  logic      rcp_ready_i,
  output rcp_req_t  rcp_o,
  input  logic      rcp_resp_valid_i,
  // The tag was used to route the response here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  rcp_resp_t rcp_resp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                          done_o,
  output logic        [      IDX_W-1:0] done_col_o,
  output logic                          singular_o,
  output logic        [       RM_W-1:0] r_mant_o,
  output logic signed [RECIP_EXP_W-1:0] r_exp_o
);

  `include "bzf_assert.svh"

  localparam int unsigned K = NUM_LAYER;
  localparam int unsigned FRAC = D_W - 2;  // pivots are Q1.30
  localparam int unsigned SH_W = $clog2(D_W);
  localparam int unsigned DROP = FRAC - RECIP_W + 1;  // pivot bits below the reciprocal input
  localparam int unsigned NEWTON_W = 14;  // extra mantissa bits from the Newton step
  localparam int unsigned MUL_LATENCY = CHOL_MUL_LATENCY;
  localparam int unsigned NEWTON_LATENCY = CHOL_MUL_SHORT_LATENCY;
  localparam int unsigned WAIT_W = $clog2(MUL_LATENCY + 1);
  localparam int unsigned P_W = D_W + RECIP_W + 1;
  localparam int unsigned DELTA_W = 40;
  localparam int unsigned Q_W = DELTA_W + RECIP_W + 2;
  localparam int unsigned C_DROP = FRAC + RECIP_W - 1 - NEWTON_W;  // correction drop, low case
  localparam int unsigned K_W = 8;
  localparam int unsigned SQ_W = 2 * D_W;
  localparam int unsigned NORM2_DROP = 14;  // |U|^2 kept with 46 fraction bits
  localparam int unsigned NORM2_W = SQ_W - NORM2_DROP + 1;
  localparam int unsigned T_W = NORM2_W + RM_W + 1;
  localparam int unsigned TSH_W = 7;
  localparam int unsigned F_W = D_W + 2;  // update kept exactly while a difference can be in range
  localparam int unsigned N_W = D_W + 3;
  localparam int unsigned C_W = F_W + 8;  // update after the coarse shift, half bit included

  typedef enum logic [3:0] {
    PV_IDLE,
    PV_PARTS,
    PV_UPDATE,
    PV_ROUND,
    PV_SUBTRACT,
    PV_CLAMP,
    PV_NORM,
    PV_SHIFT,
    PV_REQ,
    PV_WAIT,
    PV_PRODUCT,
    PV_CORRECT,
    PV_DONE
  } pv_state_e;

  pv_state_e                     state_q;
  logic        [      IDX_W-1:0] col_q;
  logic        [        D_W-2:0] norm_q;  // pivot shifted up to bit FRAC
  logic        [       SH_W-1:0] shift_q;
  logic        [    RECIP_W-1:0] m_q;
  logic signed [RECIP_EXP_W-1:0] e_q;
  logic        [     WAIT_W-1:0] wait_q;
  logic signed [    DELTA_W-1:0] delta_q;
  logic        [        K_W-1:0] k_q;
  logic                          k_high_q;  // k is FRAC + RECIP_W, else one less
  logic                          singular_q;
  logic                          partial_ready_q;
  logic signed [        D_W-1:0] partial_q;
  logic signed [     MANT_W-1:0] diag_q;
  logic                          norm2_ready_q;
  logic        [    NORM2_W-1:0] norm2_q;
  logic        [      TSH_W-1:0] update_shift_q;
  logic signed [        D_W-1:0] base_q;  // P_j held for the update
  logic signed [     MANT_W-1:0] base_diag_q;
  logic signed [        F_W-1:0] floor_q;  // update dropped to 2^-30, before rounding
  logic                          floor_fits_q;
  logic                          up_q;
  logic        [        C_W-1:0] coarse_q;
  logic                          coarse_high_q;  // bits above coarse_q are set
  logic signed [        N_W-1:0] updated_q;  // P_j minus the update, before the clamp
  logic signed [        D_W-1:0] pivot_q;  // d_j before normalization
  logic signed [     MANT_W-1:0] pivot_diag_q;
  logic                          rcp_valid_q;
  logic signed [RECIP_EXP_W-1:0] rcp_exp_q;

  // |U_{j,j-1}|^2
  logic signed [       SQ_W-1:0] square_re;
  logic signed [       SQ_W-1:0] square_im;
  logic                          square_valid_q                                       [MUL_LATENCY];

  bzf_chol_mul #(
      .A_W(D_W),
      .B_W(D_W)
  ) u_mul_square_re (
    .clk_i(clk_i),
    .a_i  (u_re_i),
    .b_i  (u_re_i),
    .p_o  (square_re)
  );

  bzf_chol_mul #(
      .A_W(D_W),
      .B_W(D_W)
  ) u_mul_square_im (
    .clk_i(clk_i),
    .a_i  (u_im_i),
    .b_i  (u_im_i),
    .p_o  (square_im)
  );

  // PIVOT UPDATE: d_j = P_j - |U_{j,j-1}|^2 / d_{j-1}
  // The rounding shift takes two cycles and the subtraction and the
  // normalization one each, to fit the clock.
  logic signed [T_W-1:0] update;
  logic        [  T_W:0] update_coarse;
  logic        [C_W-1:0] update_fine;
  logic signed [N_W-1:0] pivot_updated;
  logic signed [D_W-1:0] pivot_new;

  bzf_chol_mul #(
      .A_W(RM_W + 1),
      .B_W(NORM2_W)
  ) u_mul_update (
    .clk_i(clk_i),
    .a_i  ({1'b0, r_mant_o}),
    .b_i  (norm2_q),
    .p_o  (update)
  );

  // |U|^2 r is in units of 2^(r_exp - 46) and the pivot in 2^-30. It is
  // never negative, so rounding to nearest adds the bit below the cut. The
  // shift is split over two cycles by its high and low bits, the round-up
  // bit is subtracted with the truncated update, and an update too large for
  // the pivot range only forces the saturation.
  assign update_coarse = {update, 1'b0} >> {update_shift_q[TSH_W-1:3], 3'b000};
  assign update_fine   = coarse_q >> update_shift_q[2:0];
  assign pivot_updated = N_W'(base_q) - N_W'(floor_q) - N_W'(up_q);

  // The range is checked by bit reductions to keep compare chains out of the cycle.
  logic [N_W-D_W:0] updated_above;
  logic [  D_W-2:0] updated_low;

  assign updated_above = updated_q[N_W-1:D_W-1];
  assign updated_low   = updated_q[D_W-2:0];

  always_comb begin
    if (!floor_fits_q) begin
      pivot_new = -D_W'((1 << (D_W - 1)) - 1);
    end else if (!updated_q[N_W-1] && ((updated_above != '0) || (updated_low == '1))) begin
      pivot_new = D_W'((1 << (D_W - 1)) - 1);
    end else if (updated_q[N_W-1] && ((updated_above != '1) || (updated_low == '0))) begin
      pivot_new = -D_W'((1 << (D_W - 1)) - 1);
    end else begin
      pivot_new = D_W'(updated_q);
    end
  end

  // SINGULAR RULE AND NORMALIZATION
  logic            singular;
  logic [SH_W-1:0] lead_shift;
  logic [ D_W-2:0] pivot_mag;

  assign pivot_mag = pivot_q[D_W-2:0];
  assign singular  = (pivot_q <= 0) ||
                     ((D_W + 4)'(pivot_q) * (D_W + 4)'(8) <= (D_W + 4)'(pivot_diag_q));

  always_comb begin
    lead_shift = '0;
    for (int b = 0; b <= D_W - 2; b++) begin
      if (pivot_mag[b]) begin
        lead_shift = SH_W'(D_W - 2 - b);
      end
    end
  end

  // NEWTON STEP: r' = r (2 - d r)
  logic signed [    P_W-1:0] product;
  logic signed [    Q_W-1:0] correction;
  logic signed [    P_W-1:0] delta_full;
  logic        [   RM_W-1:0] correction_floor;
  logic                      correction_half;
  logic                      correction_low_zero;
  logic                      correction_up;
  logic        [RECIP_W+1:0] correction_factor_q;

  bzf_chol_mul #(
      .A_W  (RECIP_W + 1),
      .B_W  (D_W),
      .SPLIT(1'b0)
  ) u_mul_product (
    .clk_i(clk_i),
    .a_i  ({1'b0, m_q}),
    .b_i  ({1'b0, norm_q}),
    .p_o  (product)
  );


  bzf_chol_mul #(
      .A_W  (RECIP_W + 2),
      .B_W  (DELTA_W),
      .SPLIT(1'b0)
  ) u_mul_correction (
    .clk_i(clk_i),
    .a_i  (correction_factor_q),
    .b_i  (delta_q),
    .p_o  (correction)
  );

  // 2^k lies above the bits kept in delta_q, so only the range assertion
  // needs the subtraction.
  assign delta_full          = product - (P_W'(1) <<< k_q);

  // The correction is rounded to nearest with ties away from zero. The
  // round-up bit goes in as the carry of the subtraction so that only one
  // add remains in the cycle.
  assign correction_floor    = RM_W'(correction >>> (C_DROP + 1));
  assign correction_half     = correction[C_DROP];
  assign correction_low_zero = (correction[C_DROP-1:0] == '0);
  assign correction_up       = correction_half && !(correction[Q_W-1] && correction_low_zero);

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= PV_IDLE;
      col_q               <= '0;
      norm_q              <= '0;
      shift_q             <= '0;
      m_q                 <= '0;
      e_q                 <= '0;
      wait_q              <= '0;
      delta_q             <= '0;
      k_q                 <= '0;
      singular_q          <= 1'b0;
      r_mant_o            <= '0;
      r_exp_o             <= '0;
      partial_ready_q     <= 1'b0;
      partial_q           <= '0;
      diag_q              <= '0;
      norm2_ready_q       <= 1'b0;
      norm2_q             <= '0;
      update_shift_q      <= '0;
      base_q              <= '0;
      base_diag_q         <= '0;
      floor_q             <= '0;
      floor_fits_q        <= 1'b0;
      up_q                <= 1'b0;
      coarse_q            <= '0;
      coarse_high_q       <= 1'b0;
      updated_q           <= '0;
      pivot_q             <= '0;
      pivot_diag_q        <= '0;
      correction_factor_q <= '0;
      k_high_q            <= 1'b0;
      rcp_valid_q         <= 1'b0;
      rcp_exp_q           <= '0;
      for (int s = 0; s < MUL_LATENCY; s++) begin
        square_valid_q[s] <= 1'b0;
      end
    end else begin
      // parts of the next pivot
      square_valid_q[0] <= u_valid_i;
      for (int s = 1; s < MUL_LATENCY; s++) begin
        square_valid_q[s] <= square_valid_q[s-1];
      end
      if (square_valid_q[MUL_LATENCY-1]) begin
        norm2_q       <= NORM2_W'((square_re + square_im) >>> NORM2_DROP);
        norm2_ready_q <= 1'b1;
      end
      if (partial_valid_i) begin
        partial_q       <= pivot_i;
        diag_q          <= pivot_diag_i;
        partial_ready_q <= 1'b1;
      end

      case (state_q)
        PV_IDLE: begin
          if (first_valid_i) begin
            col_q           <= '0;
            partial_ready_q <= 1'b0;
            norm2_ready_q   <= 1'b0;
            pivot_q         <= pivot_i;
            pivot_diag_q    <= pivot_diag_i;
            state_q         <= PV_NORM;
          end
        end
        PV_PARTS: begin
          if (partial_ready_q && norm2_ready_q) begin
            partial_ready_q <= 1'b0;
            norm2_ready_q   <= 1'b0;
            base_q          <= partial_q;
            base_diag_q     <= diag_q;
            wait_q          <= '0;
            state_q         <= PV_UPDATE;
          end
        end
        PV_UPDATE: begin
          wait_q <= wait_q + WAIT_W'(1);
          if (wait_q == WAIT_W'(MUL_LATENCY)) begin
            coarse_q      <= update_coarse[C_W-1:0];
            coarse_high_q <= (update_coarse[T_W:C_W] != '0);
            state_q       <= PV_ROUND;
          end
        end
        PV_ROUND: begin
          up_q         <= update_fine[0];
          floor_q      <= F_W'(update_fine[C_W-1:1]);
          floor_fits_q <= !coarse_high_q && (update_fine[C_W-1:F_W] == '0);
          state_q      <= PV_SUBTRACT;
        end
        PV_SUBTRACT: begin
          updated_q <= pivot_updated;
          state_q   <= PV_CLAMP;
        end
        PV_CLAMP: begin
          pivot_q      <= pivot_new;
          pivot_diag_q <= base_diag_q;
          state_q      <= PV_NORM;
        end
        PV_NORM: begin
          shift_q    <= lead_shift;
          singular_q <= singular;
          state_q    <= singular ? PV_DONE : PV_SHIFT;
        end
        PV_SHIFT: begin
          rcp_exp_q <= signed'(RECIP_EXP_W'(DROP)) - signed'(RECIP_EXP_W'(FRAC)) -
                       signed'(RECIP_EXP_W'(shift_q));
          norm_q <= pivot_mag << shift_q;
          rcp_valid_q <= 1'b1;
          state_q <= PV_REQ;
        end
        PV_REQ: begin
          if (rcp_ready_i) begin
            rcp_valid_q <= 1'b0;
            state_q     <= PV_WAIT;
          end
        end
        PV_WAIT: begin
          if (rcp_resp_valid_i) begin
            m_q <= rcp_resp_i.mant;
            e_q <= rcp_resp_i.exp;
            k_q     <= K_W'(signed'(RECIP_EXP_W'(FRAC)) + signed'(RECIP_EXP_W'(shift_q)) -
                           rcp_resp_i.exp);
            k_high_q <= (RECIP_EXP_W'(FRAC + RECIP_W) == RECIP_EXP_W'(FRAC) +
                         RECIP_EXP_W'(shift_q) - rcp_resp_i.exp);
            wait_q <= '0;
            if (rcp_resp_i.err) begin
              singular_q <= 1'b1;
              state_q    <= PV_DONE;
            end else begin
              state_q <= PV_PRODUCT;
            end
          end
        end
        // The correction is dropped by k - NEWTON_W, one of two values. The
        // low case takes 2 m as its factor, so that one fixed drop serves both.
        PV_PRODUCT: begin
          correction_factor_q <= k_high_q ? {2'b00, m_q} : {1'b0, m_q, 1'b0};
          wait_q <= wait_q + WAIT_W'(1);
          if (wait_q == WAIT_W'(NEWTON_LATENCY)) begin
            delta_q <= DELTA_W'(product);
            wait_q  <= '0;
            state_q <= PV_CORRECT;
          end
        end
        PV_CORRECT: begin
          wait_q <= wait_q + WAIT_W'(1);
          if (wait_q == WAIT_W'(NEWTON_LATENCY)) begin
            r_mant_o <= (RM_W'(m_q) << NEWTON_W) + ~correction_floor + RM_W'(!correction_up);
            r_exp_o <= e_q - RECIP_EXP_W'(NEWTON_W);
            update_shift_q <= TSH_W'(signed'(RECIP_EXP_W'(2 * FRAC - NORM2_DROP - FRAC + NEWTON_W)) -
                                     e_q);
            state_q <= PV_DONE;
          end
        end
        // The update multiplier already sees the new reciprocal here, so
        // with both parts in hand its first cycle counts.
        default: begin
          col_q <= col_q + IDX_W'(1);
          if (singular_q || col_q == IDX_W'(K - 1)) begin
            state_q <= PV_IDLE;
          end else if (partial_ready_q && norm2_ready_q) begin
            partial_ready_q <= 1'b0;
            norm2_ready_q   <= 1'b0;
            base_q          <= partial_q;
            base_diag_q     <= diag_q;
            wait_q          <= WAIT_W'(1);
            state_q         <= PV_UPDATE;
          end else begin
            state_q <= PV_PARTS;
          end
        end
      endcase
    end
  end

  assign done_o      = (state_q == PV_DONE);
  assign done_col_o  = col_q;
  assign singular_o  = singular_q;

  // RECIPROCAL REQUEST
  // The request leaves from flops, so that the arbitration can pass it to
  // the port without registering it again.
  assign rcp_valid_o = rcp_valid_q;

  always_comb begin
    rcp_o = '0;
    rcp_o.op = RCP_INV;
    rcp_o.mant = (RECIP_W + 1)'(norm_q[D_W-2-:RECIP_W]);
    rcp_o.exp = rcp_exp_q;
  end

  `BZF_ASSERT_HANDSHAKE(rcp_req, rcp_valid_o, rcp_ready_i, rcp_o)
  `BZF_ASSERT(rcp_valid_in_req, rcp_valid_q == (state_q == PV_REQ))
  `BZF_ASSERT(first_when_idle, first_valid_i |-> state_q == PV_IDLE)
  `BZF_ASSERT(update_not_negative,
              state_q == PV_UPDATE && wait_q == WAIT_W'(MUL_LATENCY) |-> !update[T_W-1])
  `BZF_ASSERT(partial_not_overwritten, partial_valid_i |-> !partial_ready_q)
  `BZF_ASSERT(square_not_overwritten, square_valid_q[MUL_LATENCY-1] |-> !norm2_ready_q)
  `BZF_ASSERT(
      newton_range,
      state_q == PV_PRODUCT && wait_q == WAIT_W'(NEWTON_LATENCY) |-> (k_q == K_W'(FRAC + RECIP_W - 1) || k_q == K_W'(FRAC + RECIP_W)) && (delta_full < (P_W'(1) <<< (DELTA_W - 1))) && (delta_full > -(P_W'(1) <<< (DELTA_W - 1))))

endmodule
