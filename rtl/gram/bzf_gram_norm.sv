// Normalization of the raw Gram entries into the rows of A', NORM_PAR entries a cycle.
module bzf_gram_norm
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_gram_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       feeding_i,               // head_i holds the entries of norm_step_i
  input  norm_step_t norm_step_i,
  input  raw_t       head_i     [ NORM_PAR],
  input  tshift_t    t_i        [NUM_LAYER],
  input  logic       send_i,                  // rows are being sent, no more writes
  input  logic       advance_i,               // row 0 is taken, the rest move up
  output krow_t      row_o
);

  `include "bzf_assert.svh"

  localparam int unsigned MAG_LO_W = RAW_W / 2;  // low part of the split negation
  localparam int unsigned WIDE_W = RAW_W + 17;
  localparam int unsigned Z_W = 19;
  localparam int unsigned MANT_MAX = (1 << (MANT_W - 1)) - 1;

  // Magnitude rounded half away from zero and saturated to 18 bits. The sign is put
  // back in the next stage.
  function automatic logic [MANT_W-1:0] round_mag(logic [Z_W-1:0] z, logic ovf);
    logic [Z_W:0] rounded;
    rounded = ({1'b0, z} + (Z_W + 1)'(1)) >> 1;
    if (ovf || (rounded > (Z_W + 1)'(MANT_MAX))) begin
      return MANT_W'(MANT_MAX);
    end
    return MANT_W'(rounded);
  endfunction

  // PIPELINE
  logic n0_valid_q[NORM_PAR];
  logic [LAYER_W-1:0] n0_row_q[NORM_PAR];
  logic [LAYER_W-1:0] n0_col_q[NORM_PAR];
  logic n0_neg_q[NORM_PAR][2];
  logic [MAG_LO_W:0] n0_lo_q[NORM_PAR][2];  // low part plus its carry
  logic [RAW_W-MAG_LO_W-1:0] n0_hi_q[NORM_PAR][2];
  logic n1_valid_q[NORM_PAR];
  logic [LAYER_W-1:0] n1_row_q[NORM_PAR];
  logic [LAYER_W-1:0] n1_col_q[NORM_PAR];
  logic [SH_W-1:0] n1_sh_q[NORM_PAR];
  logic [RAW_W-1:0] n1_mag_q[NORM_PAR][2];
  logic n1_neg_q[NORM_PAR][2];
  logic n2_valid_q[NORM_PAR];
  logic [LAYER_W-1:0] n2_row_q[NORM_PAR];
  logic [LAYER_W-1:0] n2_col_q[NORM_PAR];
  logic [Z_W-1:0] n2_z_q[NORM_PAR][2];
  logic n2_ovf_q[NORM_PAR][2];
  logic n2_neg_q[NORM_PAR][2];
  logic n3_valid_q[NORM_PAR];
  logic n3_diag_q[NORM_PAR];
  logic [NUM_LAYER-1:0] n3_row_hot_q[NORM_PAR];
  logic [NUM_LAYER-1:0] n3_col_hot_q[NORM_PAR];
  logic [MANT_W-1:0] n3_mag_q[NORM_PAR][2];
  logic n3_neg_q[NORM_PAR][2];
  logic [NUM_LAYER-1:0] n4_row_hot_q[NORM_PAR];  // zero when the slot is empty
  logic [NUM_LAYER-1:0] n4_col_hot_q[NORM_PAR];
  logic [NUM_LAYER-1:0] n4_mirror_hot_q[NORM_PAR];  // row of the mirror, zero on the diagonal
  cplx18_t n4_value_q[NORM_PAR];
  cplx18_t n4_mirror_q[NORM_PAR];
  krow_t norm_q[NUM_LAYER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        n0_valid_q[slot] <= 1'b0;
        n1_valid_q[slot] <= 1'b0;
        n2_valid_q[slot] <= 1'b0;
        n3_valid_q[slot] <= 1'b0;
      end
    end else begin
      for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
        n0_valid_q[slot] <= feeding_i && ((int'(norm_step_i) * NORM_PAR + slot) < NUM_PAIR);
        n1_valid_q[slot] <= n0_valid_q[slot];
        n2_valid_q[slot] <= n1_valid_q[slot];
        n3_valid_q[slot] <= n2_valid_q[slot];
      end
    end
  end

  // Stage 0 takes the raw entries at the head of the raw store, which shifts by NORM_PAR
  // each step, and starts the negation on the low half. The pair index comes from the step
  // alone, with no choice on feeding_i, because a choice plus the slot offset reads as a pair
  // table read past its end. The slot's valid gates its use.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic pair_t pair = pair_t'(int'(norm_step_i) * NORM_PAR + slot);
      n0_row_q[slot] <= PAIR_ROW[pair];
      n0_col_q[slot] <= PAIR_COL[pair];
      for (int unsigned part = 0; part < 2; part++) begin
        automatic logic [RAW_W-1:0] raw = (part == 0) ? head_i[slot].re : head_i[slot].im;
        automatic logic neg = raw[RAW_W-1];
        automatic logic [RAW_W-1:0] ones = neg ? ~raw : raw;
        n0_neg_q[slot][part] <= neg;
        n0_lo_q[slot][part]  <= (MAG_LO_W + 1)'(ones[MAG_LO_W-1:0]) + (MAG_LO_W + 1)'(neg);
        n0_hi_q[slot][part]  <= ones[RAW_W-1:MAG_LO_W];
      end
    end
  end

  // Stage 1 finishes the magnitudes and forms the shift from t_row + t_col.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic
      logic signed [TSHIFT_W:0]
      total = (TSHIFT_W + 1)'(t_i[n0_row_q[slot]]) + (TSHIFT_W + 1)'(t_i[n0_col_q[slot]]);
      n1_row_q[slot] <= n0_row_q[slot];
      n1_col_q[slot] <= n0_col_q[slot];
      n1_sh_q[slot]  <= SH_W'(total + (TSHIFT_W + 1)'(16));
      for (int unsigned part = 0; part < 2; part++) begin
        n1_neg_q[slot][part] <= n0_neg_q[slot][part];
        n1_mag_q[slot][part] <= {
          n0_hi_q[slot][part] + (RAW_W - MAG_LO_W)'(n0_lo_q[slot][part][MAG_LO_W]),
          n0_lo_q[slot][part][MAG_LO_W-1:0]
        };
      end
    end
  end

  // Stage 2 forms floor(|x| * 2^(1 - s)) as {|x|, 17 zeros} >> (s + 16), flagging overflow.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      n2_row_q[slot] <= n1_row_q[slot];
      n2_col_q[slot] <= n1_col_q[slot];
      for (int unsigned part = 0; part < 2; part++) begin
        automatic logic [WIDE_W-1:0] wide = {n1_mag_q[slot][part], 17'd0} >> n1_sh_q[slot];
        n2_z_q[slot][part]   <= wide[Z_W-1:0];
        n2_ovf_q[slot][part] <= |wide[WIDE_W-1:Z_W];
        n2_neg_q[slot][part] <= n1_neg_q[slot][part];
      end
    end
  end

  // Stage 3 rounds the magnitudes and decodes the places of the entry and its mirror.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      n3_diag_q[slot]    <= (n2_row_q[slot] == n2_col_q[slot]);
      n3_row_hot_q[slot] <= NUM_LAYER'(1) << n2_row_q[slot];
      n3_col_hot_q[slot] <= NUM_LAYER'(1) << n2_col_q[slot];
      for (int unsigned part = 0; part < 2; part++) begin
        n3_mag_q[slot][part] <= round_mag(n2_z_q[slot][part], n2_ovf_q[slot][part]);
        n3_neg_q[slot][part] <= n2_neg_q[slot][part];
      end
    end
  end

  // Stage 4 puts the signs back. The mirror is the conjugate, so its imaginary part takes
  // the magnitude with the opposite sign.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      automatic logic signed [MANT_W-1:0] re_pos = $signed(n3_mag_q[slot][0]);
      automatic logic signed [MANT_W-1:0] im_pos = $signed(n3_mag_q[slot][1]);
      n4_row_hot_q[slot]    <= n3_valid_q[slot] ? n3_row_hot_q[slot] : '0;
      n4_col_hot_q[slot]    <= n3_col_hot_q[slot];
      n4_mirror_hot_q[slot] <= (n3_valid_q[slot] && !n3_diag_q[slot]) ? n3_row_hot_q[slot] : '0;
      n4_value_q[slot].re  <= n3_neg_q[slot][0] ? -re_pos : re_pos;
      n4_value_q[slot].im  <= n3_neg_q[slot][1] ? -im_pos : im_pos;
      n4_mirror_q[slot].re <= n3_neg_q[slot][0] ? -re_pos : re_pos;
      n4_mirror_q[slot].im <= n3_neg_q[slot][1] ? im_pos : -im_pos;
    end
  end

  // The write is an AND-OR over the slots because no two of them hit the same place.
  always_ff @(posedge clk_i) begin
    if (send_i) begin
      if (advance_i) begin
        for (int unsigned row = 0; row + 1 < NUM_LAYER; row++) begin
          norm_q[row] <= norm_q[row+1];
        end
      end
    end else begin
      for (int unsigned row = 0; row < NUM_LAYER; row++) begin
        for (int unsigned col = 0; col < NUM_LAYER; col++) begin
          automatic logic hit = 1'b0;
          automatic cplx18_t data = '0;
          for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
            automatic logic direct = n4_row_hot_q[slot][row] && n4_col_hot_q[slot][col];
            automatic logic mirror = n4_mirror_hot_q[slot][col] && n4_col_hot_q[slot][row];
            hit = hit | direct | mirror;
            data = data | ({$bits(cplx18_t) {direct}} & n4_value_q[slot]) |
                ({$bits(cplx18_t) {mirror}} & n4_mirror_q[slot]);
          end
          if (hit) begin
            norm_q[row][col] <= data;
          end
        end
      end
    end
  end

  assign row_o = norm_q[0];

`ifndef SYNTHESIS
  logic writing;

  always_comb begin
    writing = 1'b0;
    for (int unsigned slot = 0; slot < NORM_PAR; slot++) begin
      writing |= (n4_row_hot_q[slot] != '0);
    end
  end

  `BZF_ASSERT(a_norm_no_write_in_send, send_i |-> !writing)
  `BZF_ASSERT(a_norm_step_range, feeding_i |-> (32'(norm_step_i) < NORM_STEPS))
`endif
  `BZF_ASSERT(a_norm_head_known, feeding_i |-> !$isunknown(head_i[0]))

endmodule
