// Context scratchpad: H rows and auxiliary K x K words of every carrier.
module bzf_scratch
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // row writes from fetch
  input logic     hwr_valid_i,
  input hrow_wr_t hwr_i,

  // H reads
  input  logic       [HRD_CLIENTS-1:0] hrd_req_i,
  input  hrow_addr_t [HRD_CLIENTS-1:0] hrd_addr_i,
  output logic       [HRD_CLIENTS-1:0] hrd_gnt_o,
  output logic       [HRD_CLIENTS-1:0] hrd_rvalid_o,
  output hrow_t                        hrd_rdata_o,

  // auxiliary words
  input  logic     [AUX_CLIENTS-1:0] aux_req_i,
  input  aux_req_t [AUX_CLIENTS-1:0] aux_i,
  output logic     [AUX_CLIENTS-1:0] aux_gnt_o,
  output logic     [AUX_CLIENTS-1:0] aux_rvalid_o,
  output krow_t                      aux_rdata_o
);

  `include "bzf_assert.svh"

  localparam int unsigned WORDS = NUM_CTX * NUM_LAYER;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned AUX_IDX_W = $clog2(AUX_CLIENTS);

  // H STORE PORT
  logic   [HRD_CLIENTS-1:0] hrd_gnt;
  ctx_t                     hrd_ctx;
  layer_t                   hrd_row;
  logic                     h_ce;
  logic   [WORD_ADDR_W-1:0] h_addr;
  logic   [HRD_CLIENTS-1:0] hrd_rvalid_q;

  // A row write takes the port, otherwise the lowest requesting client.
  always_comb begin
    hrd_gnt = '0;
    hrd_ctx = hrd_addr_i[0].ctx;
    hrd_row = hrd_addr_i[0].row;
    for (int client = HRD_CLIENTS - 1; client >= 0; client--) begin
      if (hrd_req_i[client]) begin
        hrd_gnt = '0;
        hrd_gnt[client] = !hwr_valid_i;
        hrd_ctx = hrd_addr_i[client].ctx;
        hrd_row = hrd_addr_i[client].row;
      end
    end
  end

  assign h_ce   = hwr_valid_i || (|hrd_gnt);
  assign h_addr = hwr_valid_i ? {hwr_i.addr.ctx, hwr_i.addr.row} : {hrd_ctx, hrd_row};

  bzf_ram_1p #(
      .WIDTH(ROW_BITS),
      .DEPTH(WORDS)
  ) u_h_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .ce_i   (h_ce),
    .we_i   (hwr_valid_i),
    .addr_i (h_addr),
    .wdata_i(hwr_i.data),
    .rdata_o(hrd_rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hrd_rvalid_q <= '0;
    end else begin
      hrd_rvalid_q <= hrd_gnt;
    end
  end

  assign hrd_gnt_o    = hrd_gnt;
  assign hrd_rvalid_o = hrd_rvalid_q;

  // AUX STORE PORT
  logic   [AUX_CLIENTS-1:0] aux_gnt;
  logic   [  AUX_IDX_W-1:0] aux_idx;
  logic                     aux_any;
  logic                     aux_we;
  ctx_t                     aux_ctx;
  layer_t                   aux_word;
  krow_t                    aux_wdata;
  logic   [AUX_CLIENTS-1:0] aux_rvalid_q;

  bzf_rr_arb #(
      .N(AUX_CLIENTS)
  ) u_aux_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (aux_req_i),
    .accept_i   (aux_any),
    .gnt_o      (aux_gnt),
    .gnt_idx_o  (aux_idx),
    .gnt_valid_o(aux_any)
  );

  assign aux_we    = aux_i[aux_idx].we;
  assign aux_ctx   = aux_i[aux_idx].ctx;
  assign aux_word  = aux_i[aux_idx].word;
  assign aux_wdata = aux_i[aux_idx].data;

  bzf_ram_1p #(
      .WIDTH(AUX_BITS),
      .DEPTH(WORDS)
  ) u_aux_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .ce_i   (aux_any),
    .we_i   (aux_we),
    .addr_i ({aux_ctx, aux_word}),
    .wdata_i(aux_wdata),
    .rdata_o(aux_rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_rvalid_q <= '0;
    end else begin
      aux_rvalid_q <= aux_gnt & {AUX_CLIENTS{!aux_we}};
    end
  end

  assign aux_gnt_o    = aux_gnt;
  assign aux_rvalid_o = aux_rvalid_q;

  // CARRIER PARTITION
  `BZF_ASSERT_KNOWN(a_hwr_valid_known, hwr_valid_i)
  `BZF_ASSERT_KNOWN(a_hrd_req_known, hrd_req_i)
  `BZF_ASSERT_KNOWN(a_aux_req_known, aux_req_i)
  `BZF_ASSERT(a_hwr_partition, hwr_valid_i |-> (ctx_car(hwr_i.addr.ctx) == hwr_i.addr.car))

  for (genvar client = 0; client < HRD_CLIENTS; client++) begin : g_hrd_check
    `BZF_ASSERT(a_hrd_partition,
                hrd_req_i[client] |-> (ctx_car(hrd_addr_i[client].ctx) == hrd_addr_i[client].car))
    `BZF_ASSERT_HANDSHAKE(a_hrd_req, hrd_req_i[client], hrd_gnt_o[client], hrd_addr_i[client])
  end

  for (genvar client = 0; client < AUX_CLIENTS; client++) begin : g_aux_check
    `BZF_ASSERT(a_aux_partition,
                aux_req_i[client] |-> (ctx_car(aux_i[client].ctx) == aux_i[client].car))
    `BZF_ASSERT_HANDSHAKE(a_aux_req, aux_req_i[client], aux_gnt_o[client], aux_i[client])
  end

  // ONE ACCESS A CYCLE
  `BZF_ASSERT(a_h_one_access, $onehot0({hwr_valid_i, hrd_gnt_o}))
  `BZF_ASSERT(a_aux_one_access, $onehot0(aux_gnt_o))

endmodule
