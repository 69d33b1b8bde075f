// Admission unit inside the proof's model of the work in flight, at the build's sizes.
module tb_admit
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned ENTRY_W = $clog2(NUM_CTX),
  parameter int unsigned OWED_W  = $clog2(COST_TERMS4 + 1)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic [NUM_CAR-1:0]      backlog_i,
  input  logic [NUM_CAR-1:0][7:0] share_i,
  input  logic                    gain_i,
  input  logic [ENTRY_W-1:0]      gain_entry_i,
  input  logic                    charge_valid_i,
  input  logic                    refund_valid_i,
  input  logic [ENTRY_W-1:0]      refund_entry_i,
  input  logic [        1:0]      refund_steps_i,
  input  logic                    skip_valid_i,
  input  logic [ENTRY_W-1:0]      skip_entry_i,
  input  logic [ OWED_W-1:0]      skip_cycles_i,
  input  logic                    drop_valid_i,
  input  logic [ENTRY_W-1:0]      drop_entry_i,
  input  logic                    window_start_i,
  output logic [       31:0]      gram_cycles_o,
  output logic [       31:0]      step_cycles_o,
  output logic [       31:0]      product_cycles_o,
  output logic [       31:0]      deficit_width_o
);

  assign gram_cycles_o    = G_CYCLES;
  assign step_cycles_o    = S_CYCLES;
  assign product_cycles_o = P_CYCLES;
  assign deficit_width_o  = u_model.u_admit.DEFICIT_W;

  bzf_fv_admit #(
      .NUM_CARRIERS (NUM_CAR),
      .IN_FLIGHT    (NUM_CTX),
      .G_STEPS      (G_CYCLES),
      .S_STEPS      (S_CYCLES),
      .P_STEPS      (P_CYCLES),
      .SHARE_MAX    (255),
      .EPOCH_W      (4),
      .STABLE_SHARES(1'b0)
  ) u_model (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .backlog_i     (backlog_i),
    .share_i       (share_i),
    .gain_i        (gain_i),
    .gain_entry_i  (gain_entry_i),
    .charge_valid_i(charge_valid_i),
    .refund_valid_i(refund_valid_i),
    .refund_entry_i(refund_entry_i),
    .refund_steps_i(refund_steps_i),
    .skip_valid_i  (skip_valid_i),
    .skip_entry_i  (skip_entry_i),
    .skip_cycles_i (skip_cycles_i),
    .drop_valid_i  (drop_valid_i),
    .drop_entry_i  (drop_entry_i),
    .window_start_i(window_start_i)
  );

endmodule
