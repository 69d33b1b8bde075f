// Writer response side: writes awaiting B, per-carrier counts, quiet after a window commit.
module bzf_wr_track
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter  int unsigned OUT_DEPTH = 16,                    // writes awaiting their response
  localparam int unsigned OUT_W     = $clog2(OUT_DEPTH + 1)
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               run_i,
  input logic [NUM_CAR-1:0] win_commit_i,

  input  logic   issue_i,
  input  car_t   issue_car_i,
  input  jslot_t issue_jslot_i,
  output logic   out_room_o,

  // B channel
  input  logic                m_axi_bvalid_i,
  output logic                m_axi_bready_o,
  input  logic [AXI_ID_W-1:0] m_axi_bid_i,
  input  logic [         1:0] m_axi_bresp_i,

  output logic                            b_done_o,
  output logic                            b_err_o,
  output car_t                            b_car_o,
  output jslot_t                          b_jslot_o,
  output logic   [NUM_CAR-1:0][OUT_W-1:0] car_out_o,  // writes in flight per carrier
  output logic   [NUM_CAR-1:0]            quiet_o
);

  `include "bzf_assert.svh"

  typedef struct packed {
    car_t   car;
    jslot_t jslot;
  } job_id_t;

  logic                b_fire;
  logic                track_valid;
  job_id_t             track_job;
  job_id_t             issue_job;
  logic    [OUT_W-1:0] track_count;

  assign m_axi_bready_o = run_i;
  assign b_fire         = m_axi_bvalid_i && m_axi_bready_o;
  assign issue_job      = '{car: issue_car_i, jslot: issue_jslot_i};

  bzf_fifo #(
      .WIDTH($bits(job_id_t)),
      .DEPTH(OUT_DEPTH)
  ) u_track (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (issue_i),
    .in_ready_o (out_room_o),
    .in_data_i  (issue_job),
    .out_valid_o(track_valid),
    .out_ready_i(b_fire),
    .out_data_o (track_job),
    .count_o    (track_count)
  );

  assign b_done_o  = b_fire;
  assign b_err_o   = (m_axi_bresp_i != 2'b00);
  assign b_car_o   = track_job.car;
  assign b_jslot_o = track_job.jslot;

  // CARRIER COUNTS
  logic [NUM_CAR-1:0][OUT_W-1:0] car_out_q;
  logic [NUM_CAR-1:0][OUT_W-1:0] car_out_d;
  logic [NUM_CAR-1:0][OUT_W-1:0] quiet_cnt_q;
  logic [       31:0]            car_out_sum;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      car_out_d[c] = car_out_q[c] + OUT_W'(issue_i && (issue_car_i == car_t'(c))) -
                     OUT_W'(b_fire && (track_job.car == car_t'(c)));
    end
  end

  // Bursts presented before a window commit count as issued under the old window, so
  // quiet waits for the responses of everything counted at that commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      car_out_q   <= '0;
      quiet_cnt_q <= '0;
    end else begin
      car_out_q <= car_out_d;
      for (int unsigned c = 0; c < NUM_CAR; c++) begin
        if (win_commit_i[c]) begin
          quiet_cnt_q[c] <= car_out_d[c];
        end else if (b_fire && (track_job.car == car_t'(c)) && (quiet_cnt_q[c] != '0)) begin
          quiet_cnt_q[c] <= quiet_cnt_q[c] - OUT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      quiet_o[c] = (quiet_cnt_q[c] == '0);
    end
  end

  assign car_out_o = car_out_q;

  // CHECKS
  always_comb begin
    car_out_sum = '0;
    for (int unsigned c = 0; c < NUM_CAR; c++) begin
      car_out_sum = car_out_sum + 32'(car_out_q[c]);
    end
  end

  `BZF_ASSERT(a_b_expected, b_fire |-> track_valid)
  `BZF_ASSERT(a_b_id, m_axi_bvalid_i |-> (m_axi_bid_i == '0))
  `BZF_ASSERT(a_track_room, issue_i |-> out_room_o)
  `BZF_ASSERT(a_track_matches_carriers, 32'(track_count) == car_out_sum)
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_car_check
    `BZF_ASSERT(a_car_out_no_underflow,
                (b_fire && (track_job.car == car_t'(c))) |-> (car_out_q[c] != '0))
  end

endmodule
