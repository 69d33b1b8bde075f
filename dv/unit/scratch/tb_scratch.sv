// Test harness for bzf_scratch with the client ports as flat vectors.
module tb_scratch
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  input  logic                          hwr_valid_i,
  input  logic [CAR_W-1:0]              hwr_car_i,
  input  logic [CTX_W-1:0]              hwr_ctx_i,
  input  logic [LAYER_W-1:0]            hwr_row_i,
  input  logic [ROW_BITS-1:0]           hwr_data_i,

  input  logic [HRD_CLIENTS-1:0]        hrd_req_i,
  input  logic [HRD_CLIENTS*CAR_W-1:0]  hrd_car_i,
  input  logic [HRD_CLIENTS*CTX_W-1:0]  hrd_ctx_i,
  input  logic [HRD_CLIENTS*LAYER_W-1:0] hrd_row_i,
  output logic [HRD_CLIENTS-1:0]        hrd_gnt_o,
  output logic [HRD_CLIENTS-1:0]        hrd_rvalid_o,
  output logic [ROW_BITS-1:0]           hrd_rdata_o,

  input  logic [AUX_CLIENTS-1:0]        aux_req_i,
  input  logic [AUX_CLIENTS-1:0]        aux_we_i,
  input  logic [AUX_CLIENTS*CAR_W-1:0]  aux_car_i,
  input  logic [AUX_CLIENTS*CTX_W-1:0]  aux_ctx_i,
  input  logic [AUX_CLIENTS*LAYER_W-1:0] aux_word_i,
  input  logic [AUX_CLIENTS*AUX_BITS-1:0] aux_data_i,
  output logic [AUX_CLIENTS-1:0]        aux_gnt_o,
  output logic [AUX_CLIENTS-1:0]        aux_rvalid_o,
  output logic [AUX_BITS-1:0]           aux_rdata_o
);

  hrow_wr_t                     hwr;
  hrow_addr_t [HRD_CLIENTS-1:0] hrd_addr;
  aux_req_t [AUX_CLIENTS-1:0]   aux;
  hrow_t                        hrd_rdata;
  krow_t                        aux_rdata;

  assign hwr.addr.car = hwr_car_i;
  assign hwr.addr.ctx = hwr_ctx_i;
  assign hwr.addr.row = hwr_row_i;
  assign hwr.data     = hwr_data_i;

  for (genvar client = 0; client < HRD_CLIENTS; client++) begin : g_hrd
    assign hrd_addr[client].car = hrd_car_i[client*CAR_W+:CAR_W];
    assign hrd_addr[client].ctx = hrd_ctx_i[client*CTX_W+:CTX_W];
    assign hrd_addr[client].row = hrd_row_i[client*LAYER_W+:LAYER_W];
  end

  for (genvar client = 0; client < AUX_CLIENTS; client++) begin : g_aux
    assign aux[client].we   = aux_we_i[client];
    assign aux[client].car  = aux_car_i[client*CAR_W+:CAR_W];
    assign aux[client].ctx  = aux_ctx_i[client*CTX_W+:CTX_W];
    assign aux[client].word = aux_word_i[client*LAYER_W+:LAYER_W];
    assign aux[client].data = aux_data_i[client*AUX_BITS+:AUX_BITS];
  end

  bzf_scratch u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .hwr_valid_i (hwr_valid_i),
    .hwr_i       (hwr),
    .hrd_req_i   (hrd_req_i),
    .hrd_addr_i  (hrd_addr),
    .hrd_gnt_o   (hrd_gnt_o),
    .hrd_rvalid_o(hrd_rvalid_o),
    .hrd_rdata_o (hrd_rdata),
    .aux_req_i   (aux_req_i),
    .aux_i       (aux),
    .aux_gnt_o   (aux_gnt_o),
    .aux_rvalid_o(aux_rvalid_o),
    .aux_rdata_o (aux_rdata)
  );

  assign hrd_rdata_o = hrd_rdata;
  assign aux_rdata_o = aux_rdata;

endmodule
