// Two-subband weight buffer between the product stage and the write issuer.
module bzf_wr_buf
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  localparam int unsigned BANKS  = 2,
  localparam int unsigned BEAT_W = $clog2(SUB_BEATS)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i, // low in the first cycle after reset

  // product side
  input  logic    w_valid_i,
  output logic    w_ready_o,
  input  w_beat_t w_i,
  output logic    space_o,

  // held subbands
  output logic      [BANKS-1:0] full_o,
  output sb_t       [BANKS-1:0] sb_o,
  output rec_info_t [BANKS-1:0] info_o,
  output logic                  fill_busy_o,  // a subband is partly written
  output car_t                  fill_car_o,

  // read port, data one cycle after the request
  input  logic              rd_valid_i,
  input  logic              rd_bank_i,
  input  logic [BEAT_W-1:0] rd_addr_i,
  output logic [AXI_DW-1:0] rd_data_o,

  input logic [BANKS-1:0] release_i
);

  `include "bzf_assert.svh"

  logic                   fill_bank_q;
  logic      [BEAT_W-1:0] fill_cnt_q;
  car_t                   fill_car_q;
  logic      [ BANKS-1:0] full_q;
  sb_t       [ BANKS-1:0] sb_q;
  rec_info_t [ BANKS-1:0] info_q;
  logic                   rd_bank_q;
  logic                   push;
  logic      [AXI_DW-1:0] rdata       [BANKS];

  assign w_ready_o = enable_i && !full_q[fill_bank_q];
  assign push = w_valid_i && w_ready_o;

  // A whole subband fits when the target bank is empty, or when it is partly written
  // and the other bank is free for the next subband.
  assign space_o = enable_i && !full_q[fill_bank_q] &&
                   ((fill_cnt_q == '0) || !full_q[!fill_bank_q]);

  // FILL SIDE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_bank_q <= 1'b0;
      fill_cnt_q  <= '0;
      fill_car_q  <= '0;
      full_q      <= '0;
      sb_q        <= '0;
      info_q      <= '0;
    end else begin
      full_q <= full_q & ~release_i;
      if (push) begin
        fill_car_q <= w_i.sb.car;
        if (w_i.last) begin
          fill_bank_q         <= !fill_bank_q;
          fill_cnt_q          <= '0;
          full_q[fill_bank_q] <= 1'b1;
          sb_q[fill_bank_q]   <= w_i.sb;
          info_q[fill_bank_q] <= w_i.info;
        end else begin
          fill_cnt_q <= fill_cnt_q + BEAT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_valid_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  // STORAGE
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic wr_en;
    logic rd_en;
    assign wr_en = push && (fill_bank_q == 1'(b));
    assign rd_en = rd_valid_i && (rd_bank_i == 1'(b));

    bzf_ram_1p #(
        .WIDTH(AXI_DW),
        .DEPTH(SUB_BEATS)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ce_i   (wr_en || rd_en),
      .we_i   (wr_en),
      .addr_i (wr_en ? fill_cnt_q : rd_addr_i),
      .wdata_i(w_i.data),
      .rdata_o(rdata[b])
    );

    `BZF_ASSERT(a_bank_one_access, !(wr_en && rd_en))
    `BZF_ASSERT(a_read_full_bank, rd_en |-> full_q[b])
  end

  assign rd_data_o   = rdata[rd_bank_q];
  assign full_o      = full_q;
  assign sb_o        = sb_q;
  assign info_o      = info_q;
  assign fill_busy_o = (fill_cnt_q != '0);
  assign fill_car_o  = fill_car_q;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_w_in, w_valid_i, w_ready_o, w_i)
  `BZF_ASSERT(a_last_at_subband_end, push |-> (w_i.last == (fill_cnt_q == BEAT_W'(SUB_BEATS - 1))))
  `BZF_ASSERT(a_release_full, ((release_i & ~full_q) == '0))
  `BZF_ASSERT(a_one_car_per_subband, (push && (fill_cnt_q != '0)) |-> (w_i.sb.car == fill_car_q))

endmodule
