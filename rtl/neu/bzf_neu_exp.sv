// Block exponent of each new X column, from the V of its group.
module bzf_neu_exp
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_neu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic start_i,  // V is written at the end of this cycle
  input grp_t grp_i,  // group and step of that V, held from the next cycle
  input step_t step_i,
  input cplxv_t v_i[CPG][NUM_LAYER],
  input dexp_t de_i[NUM_LAYER],
  input lead_t limit_i[NUM_LAYER],  // per row, from bzf_neu_limit

  output shamt_t base_o[      CPG],  // xe_new - xe_old per column of the group
  output xexp_t  xe_o  [NUM_LAYER]
);

  `include "bzf_assert.svh"

  localparam int signed CLAMP_BELOW_DIAG = 13;  // keeps the delta term inside V_W bits
  localparam int unsigned NUM_STAGES = 6;

  function automatic blen_t bit_length(logic [V_W-1:0] value);
    bit_length = '0;
    for (int unsigned position = 0; position < V_W; position++) begin
      if (value[position]) begin
        bit_length = blen_t'(position + 1);
      end
    end
  endfunction

  // True when value + 1 is a power of two, ones from bit 0 up to the top one.
  function automatic logic low_ones(logic [V_W-1:0] value);
    low_ones = 1'b1;
    for (int unsigned position = 1; position < V_W; position++) begin
      if (value[position] && !value[position-1]) begin
        low_ones = 1'b0;
      end
    end
  endfunction

  function automatic xexp_t larger(xexp_t first, xexp_t second);
    return (second > first) ? second : first;
  endfunction

  // Largest of the quad maxima, at least the floor of the exponent range
  function automatic xexp_t quad_max(xexp_t values[QUADS]);
    xexp_t best[QUADS];
    for (int unsigned quad = 0; quad < QUADS; quad++) begin
      best[quad] = values[quad];
    end
    for (int unsigned span = 1; span < QUADS; span = span * 2) begin
      for (int unsigned quad = 0; quad + span < QUADS; quad = quad + 2 * span) begin
        best[quad] = larger(best[quad], best[quad+span]);
      end
    end
    return larger(-xexp_t'(1 << (XE_W - 2)), best[0]);
  endfunction

  // STAGES
  // Folded bit lengths, bit lengths with the leading bits checked against the
  // row's limit, exponents of the rows, maxima of four rows, maximum, then the
  // new column exponent, which is ready just as the sweep reaches its shift
  // amount stage with the first row.
  logic [NUM_STAGES-1:0] valid_q;
  blen_t fold_len_q[CPG][NUM_LAYER][2];  // bit length of the folded value
  logic fold_add_q[CPG][NUM_LAYER][2];  // negative and all ones below the top
  blen_t blen_q[CPG][NUM_LAYER];
  logic high_q[CPG][NUM_LAYER];  // the product may reach the mantissa's top at a shift of blen
  xexp_t rel_row_q[CPG][NUM_LAYER];  // bit length + D^-1 exponent + high
  xexp_t rel_quad_q[CPG][QUADS];
  xexp_t rel_q[CPG];
  shamt_t base_q[CPG];
  xexp_t xe_q[NUM_LAYER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NUM_STAGES-2:0], start_i};
    end
  end

  // The bit length of |value| needs no negation: it is the length of the
  // complement of a negative value, plus one when that complement is all ones
  // below its top bit.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned row = 0; row < NUM_LAYER; row++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          automatic vval_t value = (part == 0) ? v_i[col][row].re : v_i[col][row].im;
          automatic logic [V_W-1:0] folded = value[V_W-1] ? ~value : value;
          fold_len_q[col][row][part] <= bit_length(folded);
          fold_add_q[col][row][part] <= value[V_W-1] && low_ones(folded);
        end
      end
    end
  end

  // The product of a part with the D^-1 mantissa has b + 17 or b + 18 bits
  // for a part of bit length b, and the shift of b + 1 that suits both leaves
  // the mantissa a bit short when it has b + 17. The leading bits of the part
  // against the row's limit tell the two apart. They are read from V again
  // here, which holds for at least five cycles after it is written, and a part
  // too short to have LEAD_W leading bits takes the larger shift.
  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < CPG; col++) begin
      for (int unsigned row = 0; row < NUM_LAYER; row++) begin
        automatic blen_t length[2];
        automatic logic  above [2];
        for (int unsigned part = 0; part < 2; part++) begin
          automatic vval_t value = (part == 0) ? v_i[col][row].re : v_i[col][row].im;
          automatic logic [V_W-1:0] folded = value[V_W-1] ? ~value : value;
          automatic lead_t lead = LEAD_W'({folded, LEAD_W'(0)} >> fold_len_q[col][row][part]);
          if (fold_add_q[col][row][part]) begin
            lead = lead_t'(1) << (LEAD_W - 1);
          end
          length[part] = fold_len_q[col][row][part] + blen_t'(fold_add_q[col][row][part]);
          above[part]  = (fold_len_q[col][row][part] < blen_t'(LEAD_W)) || (lead >= limit_i[row]);
        end
        blen_q[col][row] <= (length[1] > length[0]) ? length[1] : length[0];
        high_q[col][row] <= ((length[0] >= length[1]) && above[0]) ||
            ((length[1] >= length[0]) && above[1]);
        rel_row_q[col][row] <= xexp_t'(blen_q[col][row]) + xexp_t'(de_i[row]) +
            xexp_t'(high_q[col][row]);
      end
      for (int unsigned quad = 0; quad < QUADS; quad++) begin
        rel_quad_q[col][quad] <= larger(
            larger(
                rel_row_q[col][4*quad], rel_row_q[col][4*quad+1]
            ),
            larger(
                rel_row_q[col][4*quad+2], rel_row_q[col][4*quad+3])
        );
      end
      rel_q[col] <= quad_max(rel_quad_q[col]);
    end
  end

  // NEW COLUMN EXPONENT
  // X_1 starts from the exponent of D^-1, later steps from the previous X. The
  // old exponent and the floor below the diagonal are picked a stage early, so
  // that the last stage holds only the add, the clamp and the difference.
  xexp_t old_q  [CPG];
  xexp_t floor_q[CPG];

  always_ff @(posedge clk_i) begin
    if (valid_q[NUM_STAGES-2]) begin
      for (int unsigned col = 0; col < CPG; col++) begin
        automatic logic [LAYER_W-1:0] column = LAYER_W'(32'(grp_i) * CPG + col);
        automatic xexp_t previous = '0;
        // The group is decoded, so the read of xe_q has a constant index.
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (grp_i == grp_t'(group)) begin
            previous = xe_q[group*CPG+col];
          end
        end
        old_q[col]   <= (step_i == step_t'(1)) ? xexp_t'(de_i[column]) : previous;
        floor_q[col] <= xexp_t'(de_i[column]) - xexp_t'(CLAMP_BELOW_DIAG);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[NUM_STAGES-1]) begin
      for (int unsigned col = 0; col < CPG; col++) begin
        automatic logic [LAYER_W-1:0] column = LAYER_W'(32'(grp_i) * CPG + col);
        automatic xexp_t new_exp = old_q[col] + rel_q[col];
        if (new_exp < floor_q[col]) begin
          new_exp = floor_q[col];
        end
        base_q[col]  <= SH_W'(new_exp) - SH_W'(old_q[col]);
        xe_q[column] <= new_exp;
      end
    end
  end

  assign base_o = base_q;
  assign xe_o   = xe_q;

  `BZF_ASSERT_INIT(a_exp_quads, (NUM_LAYER % 4) == 0)
  `BZF_ASSERT(a_exp_start_spaced, start_i |-> valid_q[NUM_STAGES-2:0] == '0)

endmodule
