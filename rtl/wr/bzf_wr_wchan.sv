// Writer W side: burst descriptors in order, weight buffer reads and the W beat queue.
module bzf_wr_wchan
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
#(
  parameter  int unsigned WQ_DEPTH    = 4,
  localparam int unsigned W_BURSTS    = SUB_BEATS / BURST_MAX,
  localparam int unsigned BURST_IDX_W = $clog2(W_BURSTS),
  localparam int unsigned REC_BITS    = REC_BYTES * 8,
  localparam int unsigned WQ_CNT_W    = $clog2(WQ_DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // descriptor of each accepted AW
  input  logic                   aw_fire_i,
  input  logic                   desc_ram_i,
  input  logic                   desc_bank_i,
  input  logic [BURST_IDX_W-1:0] desc_burst_i,
  input  logic                   desc_rec_i,
  input  logic [ BEAT_OFS_W-1:0] desc_lane_i,
  input  logic [   REC_BITS-1:0] desc_payload_i,
  output logic [   WQ_CNT_W-1:0] wq_count_o,

  // weight buffer reads
  output logic                         rd_valid_o,
  output logic                         rd_bank_o,
  output logic [$clog2(SUB_BEATS)-1:0] rd_addr_o,
  input  logic [           AXI_DW-1:0] rd_data_i,
  output logic [                  1:0] read_done_o, // last beat of a burst read, per bank

  // W channel
  output logic                m_axi_wvalid_o,
  input  logic                m_axi_wready_i,
  output logic [  AXI_DW-1:0] m_axi_wdata_o,
  output logic [AXI_DW/8-1:0] m_axi_wstrb_o,
  output logic                m_axi_wlast_o
);

  `include "bzf_assert.svh"

  localparam int unsigned BEAT_IDX_W = $clog2(BURST_MAX);
  localparam int unsigned WOUT_DEPTH = 4;
  localparam int unsigned WOUT_CNT_W = $clog2(WOUT_DEPTH + 1);
  localparam int unsigned WOUT_BITS = AXI_DW + BEAT_BYTES + 1;

  typedef struct packed {
    logic                   ram;
    logic                   bank;
    logic [BURST_IDX_W-1:0] burst;
    logic                   rec;
    logic [BEAT_OFS_W-1:0]  lane;
    logic [REC_BITS-1:0]    payload;
  } wdesc_t;

  wdesc_t                  aw_desc;
  wdesc_t                  wq_desc;
  logic                    wq_valid;
  logic                    wq_pop;
  logic                    wq_room_ok;
  logic                    launch;
  logic                    launch_last;
  logic   [BEAT_IDX_W-1:0] beat_q;
  logic                    pipe_valid_q;
  logic                    pipe_ram_q;
  logic                    pipe_last_q;
  logic   [    AXI_DW-1:0] pipe_data_q;
  logic   [BEAT_BYTES-1:0] pipe_strb_q;
  logic   [WOUT_CNT_W-1:0] wout_count;
  logic   [ WOUT_BITS-1:0] wout_in;
  logic   [ WOUT_BITS-1:0] wout_out;
  logic                    wout_ready;

  assign aw_desc = '{
          ram: desc_ram_i,
          bank: desc_bank_i,
          burst: desc_burst_i,
          rec: desc_rec_i,
          lane: desc_lane_i,
          payload: desc_payload_i
      };

  bzf_fifo #(
      .WIDTH($bits(wdesc_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_fire_i),
    .in_ready_o (wq_room_ok),
    .in_data_i  (aw_desc),
    .out_valid_o(wq_valid),
    .out_ready_i(wq_pop),
    .out_data_o (wq_desc),
    .count_o    (wq_count_o)
  );

  // BEATS
  assign launch      = wq_valid && ((32'(wout_count) + 32'(pipe_valid_q)) < WOUT_DEPTH);
  assign launch_last = !wq_desc.ram || (beat_q == BEAT_IDX_W'(BURST_MAX - 1));
  assign wq_pop      = launch && launch_last;

  assign rd_valid_o  = launch && wq_desc.ram;
  assign rd_bank_o   = wq_desc.bank;
  assign rd_addr_o   = {wq_desc.burst, beat_q};

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      read_done_o[b] = launch && launch_last && wq_desc.ram && (wq_desc.bank == 1'(b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      pipe_valid_q <= 1'b0;
      pipe_ram_q   <= 1'b0;
      pipe_last_q  <= 1'b0;
      pipe_data_q  <= '0;
      pipe_strb_q  <= '0;
    end else begin
      pipe_valid_q <= launch;
      if (launch) begin
        pipe_ram_q  <= wq_desc.ram;
        pipe_last_q <= launch_last;
        if (wq_desc.ram) begin
          beat_q <= beat_q + BEAT_IDX_W'(1);
        end
        if (wq_desc.rec) begin
          pipe_data_q <= {(BEAT_BYTES / REC_BYTES) {wq_desc.payload}};
          pipe_strb_q <= BEAT_BYTES'({REC_BYTES{1'b1}}) << wq_desc.lane;
        end else begin
          pipe_data_q <= {BEAT_BYTES{wq_desc.payload[7:0]}};
          pipe_strb_q <= BEAT_BYTES'(1) << wq_desc.lane;
        end
      end
    end
  end

  assign wout_in = {
    pipe_ram_q ? rd_data_i : pipe_data_q, pipe_ram_q ? {BEAT_BYTES{1'b1}} : pipe_strb_q, pipe_last_q
  };

  bzf_fifo #(
      .WIDTH(WOUT_BITS),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pipe_valid_q),
    .in_ready_o (wout_ready),
    .in_data_i  (wout_in),
    .out_valid_o(m_axi_wvalid_o),
    .out_ready_i(m_axi_wready_i),
    .out_data_o (wout_out),
    .count_o    (wout_count)
  );

  assign {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o} = wout_out;

  // CHECKS
  `BZF_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                              m_axi_wlast_o})
  `BZF_ASSERT(a_wq_room, aw_fire_i |-> wq_room_ok)
  `BZF_ASSERT(a_wout_room, pipe_valid_q |-> wout_ready)
  `BZF_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o)

endmodule
