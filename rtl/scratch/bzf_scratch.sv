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
  localparam int unsigned HRD_IDX_W = (HRD_CLIENTS > 1) ? $clog2(HRD_CLIENTS) : 1;
  localparam int unsigned AUX_IDX_W = $clog2(AUX_CLIENTS);

  // Both ports grant from registers. A grant is picked from the requests of the cycle before,
  // and a client that is granted in a cycle where it no longer requests leaves the port unused
  // for that cycle. A request is taken where it meets its grant.

  // ROW WRITE REGISTER
  // The row write takes the port one cycle after fetch offers it, so the grants of that
  // cycle are already known to be withheld.
  logic     hwr_valid_q;
  hrow_wr_t hwr_q;

  // The write valid drives the write enable of every macro, so the address select takes a
  // copy of its own, kept apart in synthesis.
  (* keep *)logic     hwr_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hwr_valid_q <= 1'b0;
      hwr_sel_q   <= 1'b0;
    end else begin
      hwr_valid_q <= hwr_valid_i;
      hwr_sel_q   <= hwr_valid_i;
    end
  end

  // The row is loaded every cycle, so that the write valid does not reach the enable of every
  // data bit.
  always_ff @(posedge clk_i) begin
    hwr_q <= hwr_i;
  end

  // H STORE PORT
  logic   [HRD_CLIENTS-1:0] hrd_pick;
  logic   [  HRD_IDX_W-1:0] hrd_pick_idx;
  logic   [HRD_CLIENTS-1:0] hrd_gnt_q;
  logic   [  HRD_IDX_W-1:0] hrd_idx_q;
  logic   [HRD_CLIENTS-1:0] hrd_take;
  ctx_t                     hrd_ctx;
  layer_t                   hrd_row;
  logic                     h_ce;
  logic   [WORD_ADDR_W-1:0] h_addr;
  logic   [HRD_CLIENTS-1:0] hrd_rvalid_q;

  // The lowest requesting client is picked.
  always_comb begin
    hrd_pick     = '0;
    hrd_pick_idx = '0;
    for (int client = HRD_CLIENTS - 1; client >= 0; client--) begin
      if (hrd_req_i[client]) begin
        hrd_pick         = '0;
        hrd_pick[client] = 1'b1;
        hrd_pick_idx     = HRD_IDX_W'(client);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hrd_gnt_q    <= '0;
      hrd_idx_q    <= '0;
      hrd_rvalid_q <= '0;
    end else begin
      hrd_gnt_q    <= hwr_valid_i ? '0 : hrd_pick;
      hrd_idx_q    <= hrd_pick_idx;
      hrd_rvalid_q <= hrd_take;
    end
  end

  assign hrd_take = hrd_gnt_q & hrd_req_i;
  assign hrd_ctx  = hrd_addr_i[hrd_idx_q].ctx;
  assign hrd_row  = hrd_addr_i[hrd_idx_q].row;
  assign h_ce     = hwr_valid_q || (hrd_take != '0);
  assign h_addr   = hwr_sel_q ? {hwr_q.addr.ctx, hwr_q.addr.row} : {hrd_ctx, hrd_row};

  bzf_ram_1p #(
      .WIDTH(ROW_BITS),
      .DEPTH(WORDS)
  ) u_h_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .ce_i   (h_ce),
    .we_i   (hwr_valid_q),
    .addr_i (h_addr),
    .wdata_i(hwr_q.data),
    .rdata_o(hrd_rdata_o)
  );

  assign hrd_gnt_o    = hrd_gnt_q;
  assign hrd_rvalid_o = hrd_rvalid_q;

  // AUX STORE PORT
  logic   [AUX_CLIENTS-1:0] aux_gnt_q;
  logic   [  AUX_IDX_W-1:0] aux_idx_q;
  logic   [AUX_CLIENTS-1:0] aux_take;
  logic                     aux_any;
  logic                     aux_we;
  ctx_t                     aux_ctx;
  layer_t                   aux_word;
  krow_t                    aux_wdata;
  logic   [AUX_CLIENTS-1:0] aux_rvalid_q;

  bzf_rr_gnt #(
      .N(AUX_CLIENTS)
  ) u_aux_gnt (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (aux_req_i),
    .gnt_o    (aux_gnt_q),
    .gnt_idx_o(aux_idx_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_rvalid_q <= '0;
    end else begin
      // Each read valid takes its client's own write enable, not the granted one, which
      // fans out to every macro of the store.
      for (int client = 0; client < AUX_CLIENTS; client++) begin
        aux_rvalid_q[client] <= aux_take[client] && !aux_i[client].we;
      end
    end
  end

  assign aux_take  = aux_gnt_q & aux_req_i;
  assign aux_any   = (aux_take != '0);
  assign aux_we    = aux_i[aux_idx_q].we;
  assign aux_ctx   = aux_i[aux_idx_q].ctx;
  assign aux_word  = aux_i[aux_idx_q].word;
  assign aux_wdata = aux_i[aux_idx_q].data;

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

  assign aux_gnt_o    = aux_gnt_q;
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

  // GRANTS
  `BZF_ASSERT(a_hrd_gnt_onehot, $onehot0(hrd_gnt_o))
  `BZF_ASSERT(a_hrd_gnt_after_req, (hrd_gnt_o != '0) |-> ($past(hrd_req_i) & hrd_gnt_o) != '0)
  `BZF_ASSERT(a_hrd_gnt_index, (hrd_gnt_o != '0) |-> hrd_gnt_o[hrd_idx_q])
  `BZF_ASSERT(a_hrd_first_served, hrd_req_i[0] && !hrd_gnt_o[0] && !hwr_valid_i |=> hrd_gnt_o[0])
  `BZF_ASSERT_KNOWN(a_gnt_known, hrd_gnt_o)
  `BZF_COVER(c_hrd_gnt_unused, (hrd_gnt_o != '0) && (hrd_take == '0))
  `BZF_COVER(c_aux_gnt_unused, (aux_gnt_o != '0) && (aux_take == '0))

  // ONE ACCESS A CYCLE
  `BZF_ASSERT(a_h_one_access, $onehot0({hwr_valid_q, hrd_gnt_o}))
  `BZF_ASSERT(a_hwr_sel_copy, hwr_sel_q == hwr_valid_q)
  `BZF_ASSERT(a_hrd_rvalid, hrd_rvalid_o == $past(hrd_take))

endmodule
