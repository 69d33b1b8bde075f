// Sizes, pair tables and types shared by the Gram units.
package bzf_gram_pkg;

  import bzf_cfg_pkg::*;
  import bzf_pkg::*;

  // SIZES
  localparam int unsigned NUM_PAIR = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned PAIR_W = $clog2(NUM_PAIR);
  localparam int unsigned PAIR_SLOTS = 2 ** PAIR_W;  // every value of pair_t
  localparam int unsigned NORM_PAR = 4;  // entries normalized per cycle
  localparam int unsigned NORM_STEPS = (NUM_PAIR + NORM_PAR - 1) / NORM_PAR;
  localparam int unsigned RAW_SLOTS = NORM_STEPS * NORM_PAR;
  localparam int unsigned NORM_LAT = 5;  // register stages ahead of the write into the A' rows
  localparam int unsigned STEP_W = $clog2(NORM_STEPS + NORM_LAT + 1);
  localparam int unsigned SIG_W = 47;
  localparam int unsigned RAW_W = SIG_W + 2;  // sig plus the Gram diagonal, signed
  localparam int unsigned SH_W = 6;
  localparam int unsigned MAX_GROUPS = NUM_LAYER / 4;

  // The pair tables cover every value of pair_t, so that a select by a pair
  // index stays in bounds. Entries past the last pair are zero.
  typedef logic [PAIR_SLOTS-1:0][LAYER_W-1:0] coord_tab_t;
  typedef logic [PAIR_SLOTS-1:0] flag_tab_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [STEP_W-1:0] norm_step_t;
  typedef logic [SIG_W-1:0] sig_t;

  typedef struct packed {
    logic signed [RAW_W-1:0] im;
    logic signed [RAW_W-1:0] re;
  } raw_t;

  // PAIR TABLES
  // Pairs (i, j >= i) are numbered row by row, which is also the issue order and the tag.
  function automatic int unsigned pair_index(int unsigned row, int unsigned col);
    return row * NUM_LAYER - (row * (row - 1)) / 2 + (col - row);
  endfunction

  function automatic coord_tab_t make_coord(logic want_col);
    coord_tab_t tab;
    tab = '0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      for (int unsigned col = row; col < NUM_LAYER; col++) begin
        tab[pair_index(row, col)] = want_col ? LAYER_W'(col) : LAYER_W'(row);
      end
    end
    return tab;
  endfunction

  function automatic flag_tab_t make_diag();
    flag_tab_t tab;
    tab = '0;
    for (int unsigned row = 0; row < NUM_LAYER; row++) begin
      tab[pair_index(row, row)] = 1'b1;
    end
    return tab;
  endfunction

  localparam coord_tab_t PAIR_ROW = make_coord(1'b0);
  localparam coord_tab_t PAIR_COL = make_coord(1'b1);
  localparam flag_tab_t PAIR_DIAG = make_diag();

endpackage
