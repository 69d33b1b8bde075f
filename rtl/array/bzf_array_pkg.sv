// Internal sizes, latencies and pipeline control of the MAC array.
package bzf_array_pkg;

  import bzf_cfg_pkg::*;
  import bzf_pkg::*;

  localparam int unsigned CLIENT_W = $clog2(ARR_CLIENTS);
  localparam int unsigned CLIENT_SLOTS = 2 ** CLIENT_W;  // every value of client_t
  localparam int unsigned PROD_W = 2 * MANT_W + 1;  // one component of a complex product
  localparam int unsigned TREE_LEVELS = $clog2(NUM_LANE);
  localparam int unsigned TREE_W = PROD_W + TREE_LEVELS;
  localparam int unsigned SHIFTED_W = PROD_W + (2 ** SHIFT_W) - 1;
  localparam int unsigned ACC_LOW_W = ACC_W / 2;  // the accumulators add in two halves

  // Cycles from the issue transfer that carries last to the result at the port.
  localparam int unsigned LANE_LATENCY = 7;
  localparam int unsigned TREE_LATENCY = 8 + TREE_LEVELS;

  typedef logic [CLIENT_W-1:0] client_t;

  typedef struct packed {
    logic               valid;
    arr_mode_e          mode;
    logic               first;
    logic               last;
    logic [SHIFT_W-1:0] shift;
    tag_t               tag;
    client_t            client;
  } arr_ctrl_t;

  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    prod_t im;
    prod_t re;
  } cplx_prod_t;

  typedef cplx_prod_t [NUM_LANE-1:0] lane_prods_t;

  // CARRY-SAVE MULTIPLY, also used by the series unit
  typedef struct packed {
    logic negative;  // top bit of the digit's triple, the sign of a nonzero digit
    logic one;
    logic two;
  } booth_digit_t;

  // Radix-4 Booth digit of the triple b[2k+1:2k-1].
  function automatic booth_digit_t booth_digit(logic [2:0] bits);
    booth_digit_t digit;
    digit.negative = bits[2];
    digit.one      = bits[1] ^ bits[0];
    digit.two      = (bits == 3'b100) || (bits == 3'b011);
    return digit;
  endfunction

  // Levels of three-to-two compression that take this many rows down to two.
  function automatic int unsigned reduce_levels(int unsigned rows);
    int unsigned levels;
    int unsigned count;
    levels = 0;
    count  = rows;
    for (int unsigned step = 0; step < 32; step++) begin
      if (count > 2) begin
        count  = count - count / 3;
        levels = levels + 1;
      end
    end
    return levels;
  endfunction

endpackage
