// Single-port synchronous RAM, tiled from PDK macros when large and built from flops otherwise.
module bzf_ram_1p #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              ce_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  `include "bzf_assert.svh"

  // MACRO CHOICE
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NUM_KINDS = 5;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 128;
      3: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 32;
      default: return 39;
    endcase
  endfunction

  // footprint in units of 0.01 um x 0.01 um
  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 3325 * 8400;
      1: return 3325 * 4680;
      2: return 1672 * 2160;
      3: return 836 * 4200;
      default: return 2033 * 16660;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned kind);
    return ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
        ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind));
  endfunction

  // Fewest macros first, then the smallest footprint.
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      if ((tiles(
              kind
          ) < tiles(
              best
          )) || ((tiles(
              kind
          ) == tiles(
              best
          )) && (64'(tiles(
              kind
          )) * kind_area(
              kind
          ) < 64'(tiles(
              best
          )) * kind_area(
              best
          )))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);

  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = best_kind();
    localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
    localparam int unsigned MACRO_WIDTH = kind_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned BANK_SLOTS = 2 ** BANK_W;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      BANK_W-1:0] bank;
    logic [      BANK_W-1:0] bank_q;  // bank of the last read
    logic [   PAD_WIDTH-1:0] wdata_pad;
    // The pad bits of the last column are never read back. Rows past the last
    // tile read as zero, so the read select by bank_q stays in bounds.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PAD_WIDTH-1:0] rdata_bank                       [BANK_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_banked
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign bank       = addr_i[ADDR_W-1-:BANK_W];
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign bank       = '0;
    end

    assign wdata_pad = PAD_WIDTH'(wdata_i);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        bzf_ram_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
          .clk_i  (clk_i),
          .ce_i   (ce_i && (bank == BANK_W'(row))),
          .we_i   (we_i),
          .addr_i (macro_addr),
          .wdata_i(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata_o(rdata_bank[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    for (genvar row = ROWS; row < BANK_SLOTS; row++) begin : g_pad_row
      assign rdata_bank[row] = '0;
    end

    // READ SELECT
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= '0;
      end else if (ce_i && !we_i) begin
        bank_q <= bank;
      end
    end

    assign rdata_o = rdata_bank[bank_q][WIDTH-1:0];

    `BZF_ASSERT(a_ram_bank_range, 32'(bank_q) < ROWS)

  end else begin : g_flops
    logic [ WIDTH-1:0] mem_q       [DEPTH];
    logic [ WIDTH-1:0] rdata_q;
    logic [ADDR_W-1:0] mem_addr;
    logic              mem_addr_ok;

    // A depth short of a power of two reads address zero past its end and
    // drops a write there.
    if (DEPTH == (1 << ADDR_W)) begin : g_full
      assign mem_addr    = addr_i;
      assign mem_addr_ok = 1'b1;
    end else begin : g_clamp
      assign mem_addr_ok = (32'(addr_i) < DEPTH);
      assign mem_addr    = mem_addr_ok ? addr_i : '0;
    end

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          if (mem_addr_ok) begin
            mem_q[mem_addr] <= wdata_i;
          end
        end else begin
          rdata_q <= mem_q[mem_addr];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  // CHECKS
  `BZF_ASSERT_KNOWN(a_ram_ce_known, ce_i)
  `BZF_ASSERT(a_ram_ctrl_known, ce_i |-> !$isunknown({we_i, addr_i}))
  `BZF_ASSERT(a_ram_addr_range, ce_i |-> (32'(addr_i) < DEPTH))

endmodule
