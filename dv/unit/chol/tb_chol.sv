// Unit harness for bzf_chol with the packed ports flattened.
module tb_chol
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          c_valid_i,
  output logic                          c_ready_o,
  input  logic [$bits(sb_t)-1:0]        c_sb_i,
  output logic                          aux_req_o,
  output logic [$bits(aux_req_t)-1:0]   aux_o,
  input  logic                          aux_gnt_i,
  input  logic                          aux_rvalid_i,
  input  logic [$bits(krow_t)-1:0]      aux_rdata_i,
  output logic                          rcp_valid_o,
  input  logic                          rcp_ready_i,
  output logic [$bits(rcp_req_t)-1:0]   rcp_o,
  input  logic                          rcp_resp_valid_i,
  input  logic [$bits(rcp_resp_t)-1:0]  rcp_resp_i,
  output logic                          done_valid_o,
  output logic [$bits(sb_t)-1:0]        done_o,
  output logic                          done_singular_o
);

  // BUILD, read by the test
  localparam int unsigned LAYERS = NUM_LAYER;
  localparam int unsigned CARRIERS = NUM_CAR;
  localparam int unsigned CONTEXTS = NUM_CTX;

  aux_req_t aux;
  rcp_req_t rcp;
  sb_t      done;

  bzf_chol u_chol (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .c_valid_i        (c_valid_i),
    .c_ready_o        (c_ready_o),
    .c_sb_i           (sb_t'(c_sb_i)),
    .aux_req_o        (aux_req_o),
    .aux_o            (aux),
    .aux_gnt_i        (aux_gnt_i),
    .aux_rvalid_i     (aux_rvalid_i),
    .aux_rdata_i      (krow_t'(aux_rdata_i)),
    .rcp_valid_o      (rcp_valid_o),
    .rcp_ready_i      (rcp_ready_i),
    .rcp_o            (rcp),
    .rcp_resp_valid_i (rcp_resp_valid_i),
    .rcp_resp_i       (rcp_resp_t'(rcp_resp_i)),
    .done_valid_o     (done_valid_o),
    .done_o           (done),
    .done_singular_o  (done_singular_o)
  );

  assign aux_o  = aux;
  assign rcp_o  = rcp;
  assign done_o = done;

  // PROBES of the factorization, read by the test
  localparam int unsigned SLOTS = 2;
  localparam int unsigned PROBE_W = 32;

  logic [SLOTS-1:0][$bits(sb_t)-1:0]                 probe_sb;
  logic [SLOTS-1:0][    LAYERS-1:0][PROBE_W-1:0]    probe_pivot;  // d_j in Q1.30
  logic [SLOTS-1:0][    LAYERS-1:0][ LAYERS-1:0][PROBE_W-1:0] probe_l_re;  // L in Q10.22
  logic [SLOTS-1:0][    LAYERS-1:0][ LAYERS-1:0][PROBE_W-1:0] probe_l_im;

  // A pivot is taken when its reciprocal is requested, undone from its normalization.
  for (genvar s = 0; s < SLOTS; s++) begin : g_probe
    assign probe_sb[s] = u_chol.g_slot[s].u_slot.sb_q;

    always_ff @(posedge clk_i) begin
      if (u_chol.g_slot[s].u_slot.u_pivot.rcp_valid_o &&
          u_chol.g_slot[s].u_slot.u_pivot.rcp_ready_i) begin
        probe_pivot[s][u_chol.g_slot[s].u_slot.u_pivot.col_q] <=
            PROBE_W'(u_chol.g_slot[s].u_slot.u_pivot.norm_q >>
                     u_chol.g_slot[s].u_slot.u_pivot.shift_q);
      end
    end

    for (genvar i = 0; i < LAYERS; i++) begin : g_row
      for (genvar j = 0; j < LAYERS; j++) begin : g_col
        assign probe_l_re[s][i][j] = u_chol.g_slot[s].u_slot.u_store.l_re_q[i][j];
        assign probe_l_im[s][i][j] = u_chol.g_slot[s].u_slot.u_store.l_im_q[i][j];
      end
    end
  end

endmodule
