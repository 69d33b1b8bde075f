// Equilibration shifts t_i from the bit lengths of the Gram diagonal.
module bzf_gram_scale
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_gram_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    scale_i,             // one of the four scale steps
  input  logic        [      1:0] step_i,
  input  logic signed [RAW_W-1:0] diag_i [NUM_LAYER],  // real part of each raw diagonal entry
  output tshift_t                 t_o    [NUM_LAYER]
);

  `include "bzf_assert.svh"

  // Bit length of a non-negative diagonal entry.
  function automatic logic [SH_W-1:0] bit_length(logic [RAW_W-2:0] value);
    logic [SH_W-1:0] len;
    len = '0;
    for (int unsigned position = 0; position < RAW_W - 1; position++) begin
      if (value[position]) begin
        len = SH_W'(position + 1);
      end
    end
    return len;
  endfunction

  function automatic tshift_t max_of_four(tshift_t first, tshift_t second, tshift_t third,
                                          tshift_t fourth);
    tshift_t left;
    tshift_t right;
    left  = (second > first) ? second : first;
    right = (fourth > third) ? fourth : third;
    return (right > left) ? right : left;
  endfunction

  tshift_t u_q                             [ NUM_LAYER];
  tshift_t t_q                             [ NUM_LAYER];
  tshift_t u_group_q                       [MAX_GROUPS];
  tshift_t u_max_q;  // largest u_i less 15
  logic    diag_negative;

  // STEPS
  // u_i from the bit length, maxima of four, the largest u_i, then t_i.
  always_ff @(posedge clk_i) begin
    if (scale_i) begin
      if (step_i == 2'd0) begin
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          automatic logic [SH_W-1:0] len = bit_length(diag_i[row][RAW_W-2:0]);
          u_q[row] <= $signed(TSHIFT_W'(len) - TSHIFT_W'(16)) >>> 1;
        end
      end else if (step_i == 2'd1) begin
        for (int unsigned group = 0; group < MAX_GROUPS; group++) begin
          u_group_q[group] <=
              max_of_four(u_q[4*group], u_q[4*group+1], u_q[4*group+2], u_q[4*group+3]);
        end
      end else if (step_i == 2'd2) begin
        u_max_q <= max_of_four(u_group_q[0], u_group_q[1%MAX_GROUPS], u_group_q[2%MAX_GROUPS],
                               u_group_q[3%MAX_GROUPS]) - TSHIFT_W'(15);
      end else begin
        for (int unsigned row = 0; row < NUM_LAYER; row++) begin
          t_q[row] <= (u_q[row] > u_max_q) ? u_q[row] : u_max_q;
        end
      end
    end
  end

  assign t_o = t_q;

  always_comb begin
    diag_negative = 1'b0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      diag_negative |= diag_i[row][RAW_W-1];
    end
  end

  `BZF_ASSERT_INIT(a_layers_grouped, (NUM_LAYER % 4) == 0 && MAX_GROUPS <= 4)
  `BZF_ASSERT(a_diag_positive, scale_i |-> !diag_negative)

endmodule
