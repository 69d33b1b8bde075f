// Test harness of the reciprocal unit with flat ports.
module tb_recip
  import bzf_pkg::*;
#(
  parameter int unsigned CLIENTS = RECIP_CLIENTS,
  parameter int unsigned MANT_BITS = RECIP_W + 1,
  parameter int unsigned EXP_BITS = RECIP_EXP_W,
  parameter int unsigned LAYERS = bzf_cfg_pkg::NUM_LAYER
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [CLIENTS-1:0]            req_valid_i,
  output logic [CLIENTS-1:0]            req_ready_o,
  input  logic [CLIENTS-1:0]            req_op_i,
  input  logic [CLIENTS*MANT_BITS-1:0]  req_mant_i,
  input  logic [CLIENTS*EXP_BITS-1:0]   req_exp_i,
  input  logic [CLIENTS*TAG_W-1:0]      req_tag_i,
  output logic [CLIENTS-1:0]            resp_valid_o,
  output logic                          resp_err_o,
  output logic [RECIP_W-1:0]            resp_mant_o,
  output logic [EXP_BITS-1:0]           resp_exp_o,
  output logic [TAG_W-1:0]              resp_tag_o
);

  rcp_req_t [RECIP_CLIENTS-1:0] req;
  rcp_resp_t                    resp;

  for (genvar client = 0; client < RECIP_CLIENTS; client++) begin : g_req
    assign req[client].op   = rcp_op_e'(req_op_i[client]);
    assign req[client].mant = req_mant_i[client*MANT_BITS+:MANT_BITS];
    assign req[client].exp  = req_exp_i[client*EXP_BITS+:EXP_BITS];
    assign req[client].tag  = req_tag_i[client*TAG_W+:TAG_W];
  end

  bzf_recip u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_i        (req),
    .resp_valid_o (resp_valid_o),
    .resp_o       (resp)
  );

  assign resp_err_o  = resp.err;
  assign resp_mant_o = resp.mant;
  assign resp_exp_o  = resp.exp;
  assign resp_tag_o  = resp.tag;

endmodule
