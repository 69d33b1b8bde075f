// Per-row bound on the leading bits of |V| for which V times the row's D^-1 mantissa fits an X mantissa.
module bzf_neu_limit
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_neu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic                 valid_i,  // D^-1 mantissa of a row
  input logic   [LAYER_W-1:0] row_i,
  input dmant_t               mant_i,

  output lead_t limit_o[NUM_LAYER],
  output logic busy_o  // a division in flight
);

  `include "bzf_assert.svh"

  // The limit of a row is floor(DIVIDEND / mant). A V part whose LEAD_W
  // leading bits, plus one, stay at or below it gives a product below
  // (2^(MANT_W-1) - 1/2) 2^b for its bit length b, which rounds into the
  // mantissa at a shift of b.
  localparam int unsigned REM_W = LEAD_W + RECIP_W + 1;
  localparam int unsigned WINDOW_W = RECIP_W + 1;
  localparam int unsigned STAGES = LEAD_W;  // the input register and every step but the last

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [$clog2(REM_W)-1:0] position_t;  // a bit of the remainder

  localparam rem_t DIVIDEND = (rem_t'(1) << (LEAD_W + MANT_W - 1)) -
      (rem_t'(1) << (LEAD_W - 1)) - rem_t'(1);

  // Restoring division step for quotient bit position, with the remainder
  // below mant * 2^(position + 1), so that it fits the window above position.
  function automatic logic [REM_W:0] divide_step(rem_t rem, dmant_t mant, position_t position);
    logic [WINDOW_W:0] difference;
    rem_t              next;
    next       = rem;
    difference = {1'b0, rem[position+:WINDOW_W]} - {2'b00, mant};
    if (!difference[WINDOW_W]) begin
      next[position+:WINDOW_W] = difference[WINDOW_W-1:0];
    end
    return {!difference[WINDOW_W], next};
  endfunction

  // DIVISION PIPELINE
  // The answer is registered as it comes, and each later stage takes one step.
  logic   [   STAGES:1] valid_q;
  logic   [LAYER_W-1:0] row_q   [ STAGES:1];
  dmant_t               mant_q  [ STAGES:1];
  rem_t                 rem_q   [ STAGES:1];
  lead_t                quot_q  [ STAGES:1];
  lead_t                limit_q [NUM_LAYER];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    rem_q[1]  <= DIVIDEND;
    quot_q[1] <= '0;
    mant_q[1] <= mant_i;
    row_q[1]  <= row_i;
    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      automatic
      logic [REM_W:0]
      step = divide_step(
          rem_q[stage-1], mant_q[stage-1], position_t'(LEAD_W + 1 - stage)
      );
      rem_q[stage]  <= step[REM_W-1:0];
      quot_q[stage] <= {quot_q[stage-1][LEAD_W-2:0], step[REM_W]};
      mant_q[stage] <= mant_q[stage-1];
      row_q[stage]  <= row_q[stage-1];
    end
  end

  // LIMITS
  logic [REM_W:0] last_step;

  assign last_step = divide_step(rem_q[STAGES], mant_q[STAGES], '0);

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGES]) begin
      limit_q[row_q[STAGES]] <= {quot_q[STAGES][LEAD_W-2:0], last_step[REM_W]};
    end
  end

  assign limit_o = limit_q;
  assign busy_o  = valid_q != '0;

  `BZF_ASSERT_INIT(a_limit_widths, MANT_W == RECIP_W && LEAD_W >= 3)
  `BZF_ASSERT(a_limit_mant_normal, valid_i |-> mant_i[RECIP_W-1])
  `BZF_ASSERT(a_limit_exact, valid_q[STAGES] |-> last_step[REM_W-1:0] < rem_t'(mant_q[STAGES]))

endmodule
