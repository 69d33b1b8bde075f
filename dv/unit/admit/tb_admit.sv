// Admission unit inside the proof's model of the work in flight, at the build's sizes.
module tb_admit
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter int unsigned ENTRY_W = $clog2(NUM_CTX),
  parameter int unsigned OWED_W  = $clog2(COST_TERMS4 + 1)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic [NUM_CAR-1:0]           backlog_i,
  input  logic [NUM_CAR-1:0][7:0]      share_i,
  input  logic                         gain_i,
  input  logic [ENTRY_W-1:0]           gain_entry_i,
  input  logic                         charge_valid_i,
  input  logic                         refund_valid_i,
  input  logic [ENTRY_W-1:0]           refund_entry_i,
  input  logic [        1:0]           refund_steps_i,
  input  logic                         skip_valid_i,
  input  logic [ENTRY_W-1:0]           skip_entry_i,
  input  logic [ OWED_W-1:0]           skip_cycles_i,
  input  logic                         drop_valid_i,
  input  logic [ENTRY_W-1:0]           drop_entry_i,
  input  logic                         window_start_i,
  // four carriers on each budget whatever the build, [0] array and [1] exact path
  input  logic [        1:0][3:0]      join_backlog_i,
  input  logic [        1:0][3:0][7:0] join_share_i,
  input  logic [        1:0]           join_gain_i,
  input  logic [        1:0]           join_charge_i,
  output logic [        1:0]           join_pick_valid_o,
  output logic [        1:0][1:0]      join_pick_o,
  output logic [       31:0]           join_in_flight_o,
  output logic [       31:0]           gram_cycles_o,
  output logic [       31:0]           step_cycles_o,
  output logic [       31:0]           product_cycles_o,
  output logic [       31:0]           deficit_width_o,
  // two carriers at the proof's sizes on each budget, [0] array and [1] exact path
  input  logic [        1:0][1:0]      replay_backlog_i,
  input  logic [        1:0][1:0][7:0] replay_share_i,
  input  logic [        1:0]           replay_gain_i,
  input  logic [        1:0]           replay_gain_entry_i,
  input  logic [        1:0]           replay_charge_i,
  input  logic [        1:0]           replay_refund_i,
  input  logic [        1:0]           replay_refund_entry_i,
  input  logic [        1:0][1:0]      replay_refund_steps_i,
  input  logic [        1:0]           replay_skip_i,
  input  logic [        1:0]           replay_skip_entry_i,
  input  logic [        1:0][2:0]      replay_skip_cycles_i,
  input  logic [        1:0]           replay_drop_i,
  input  logic [        1:0]           replay_drop_entry_i
);

  assign gram_cycles_o    = G_CYCLES;
  assign step_cycles_o    = S_CYCLES;
  assign product_cycles_o = P_CYCLES;
  assign deficit_width_o  = u_model.u_admit.LEVEL_W;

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

  // FOUR CARRIERS JOINING TOGETHER
  localparam int unsigned JOIN_IN_FLIGHT = 4 * CTX_PER_CAR;

  assign join_in_flight_o = JOIN_IN_FLIGHT;

  for (genvar budget = 0; budget < 2; budget++) begin : g_join
    /* verilator lint_off UNUSEDSIGNAL */
    logic [9:0]      share_sum;
    logic [3:0][3:0] epoch;
    /* verilator lint_on UNUSEDSIGNAL */

    bzf_sched_admit #(
        .NUM_CARRIERS(4),
        .COST        ((budget == 0) ? COST_TERMS4 : 1),
        .IN_FLIGHT   (JOIN_IN_FLIGHT),
        .REFUND_W    (1),
        .EPOCH_W     (4)
    ) u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .backlog_i     (join_backlog_i[budget]),
      .share_i       (join_share_i[budget]),
      .gain_i        (join_gain_i[budget]),
      .charge_valid_i(join_charge_i[budget]),
      .charge_idx_i  (join_pick_o[budget]),
      .refund_valid_i(1'b0),
      .refund_idx_i  ('0),
      .refund_i      ('0),
      .refund_epoch_i('0),
      .skip_valid_i  (1'b0),
      .skip_idx_i    ('0),
      .skip_i        ('0),
      .skip_epoch_i  ('0),
      .pick_valid_o  (join_pick_valid_o[budget]),
      .pick_idx_o    (join_pick_o[budget]),
      .share_sum_o   (share_sum),
      .epoch_o       (epoch)
    );
  end

  // REPLAYED CASES AT THE PROOF SIZES
  // The model's own window stays closed, because the test counts the window itself.
  for (genvar budget = 0; budget < 2; budget++) begin : g_replay
    localparam int unsigned OWED_W = (budget == 0) ? 3 : 1;

    bzf_fv_admit #(
        .NUM_CARRIERS (2),
        .IN_FLIGHT    (2),
        .G_STEPS      (1),
        .S_STEPS      (1),
        .P_STEPS      (1),
        .SHARE_MAX    (3),
        .EPOCH_W      (2),
        .STABLE_SHARES(1'b1),
        .EXACT        (budget == 1)
    ) u_model (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .backlog_i     (replay_backlog_i[budget]),
      .share_i       (replay_share_i[budget]),
      .gain_i        (replay_gain_i[budget]),
      .gain_entry_i  (replay_gain_entry_i[budget]),
      .charge_valid_i(replay_charge_i[budget]),
      .refund_valid_i(replay_refund_i[budget]),
      .refund_entry_i(replay_refund_entry_i[budget]),
      .refund_steps_i(replay_refund_steps_i[budget]),
      .skip_valid_i  (replay_skip_i[budget]),
      .skip_entry_i  (replay_skip_entry_i[budget]),
      .skip_cycles_i (replay_skip_cycles_i[budget][OWED_W-1:0]),
      .drop_valid_i  (replay_drop_i[budget]),
      .drop_entry_i  (replay_drop_entry_i[budget]),
      .window_start_i(1'b0)
    );
  end

endmodule
