// AXI4-Lite register file with the descriptor rings and job slot records.
module bzf_regs
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // AXI4-Lite subordinate
  input  logic        s_axil_awvalid_i,
  output logic        s_axil_awready_o,
  input  logic [15:0] s_axil_awaddr_i,
  input  logic [ 2:0] s_axil_awprot_i,
  input  logic        s_axil_wvalid_i,
  output logic        s_axil_wready_o,
  input  logic [31:0] s_axil_wdata_i,
  input  logic [ 3:0] s_axil_wstrb_i,
  output logic        s_axil_bvalid_o,
  input  logic        s_axil_bready_i,
  output logic [ 1:0] s_axil_bresp_o,
  input  logic        s_axil_arvalid_i,
  output logic        s_axil_arready_o,
  input  logic [15:0] s_axil_araddr_i,
  input  logic [ 2:0] s_axil_arprot_i,
  output logic        s_axil_rvalid_o,
  input  logic        s_axil_rready_i,
  output logic [31:0] s_axil_rdata_o,
  output logic [ 1:0] s_axil_rresp_o,

  // configuration and rings
  output cfg_table_t               cfg_o,
  output logic       [NUM_CAR-1:0] win_commit_o,
  output logic       [       31:0] time_o,
  output logic       [NUM_CAR-1:0] ring_valid_o,
  output desc_t      [NUM_CAR-1:0] ring_desc_o,
  input  logic       [NUM_CAR-1:0] ring_pop_i,
  input  logic       [NUM_CAR-1:0] ring_flush_i,

  // job events and status
  input  logic                        job_take_valid_i,
  input  job_take_t                   job_take_i,
  input  logic                        res_valid_i,
  input  res_evt_t                    res_i,
  input  logic          [NUM_CAR-1:0] job_end_valid_i,
  input  job_end_t      [NUM_CAR-1:0] job_end_i,
  input  sched_status_t [NUM_CAR-1:0] sched_status_i,
  input  logic          [NUM_CAR-1:0] commit_pending_i,
  input  logic          [NUM_CAR-1:0] bank_sel_i,
  input  logic          [NUM_CAR-1:0] fetch_quiet_i,
  input  logic          [NUM_CAR-1:0] wr_quiet_i,
  input  err_vec_t                    err_sched_i,
  input  err_vec_t                    err_fetch_i,
  input  err_vec_t                    err_wr_i,
  output logic                        irq_o
);

  `include "bzf_assert.svh"

  localparam int unsigned OFFSET_W = 9;  // every block spans 0x200 bytes
  localparam int unsigned BLOCK_W = 16 - OFFSET_W;
  localparam int unsigned IRQ_W = 24;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [OFFSET_W-1:0] OFS_ID = 'h000;
  localparam logic [OFFSET_W-1:0] OFS_BUILD = 'h004;
  localparam logic [OFFSET_W-1:0] OFS_TIME = 'h008;
  localparam logic [OFFSET_W-1:0] OFS_IRQ_STATUS = 'h010;
  localparam logic [OFFSET_W-1:0] OFS_IRQ_ENABLE = 'h014;

  localparam logic [31:0] ID_VALUE = 32'h425A_0100;
  localparam logic [31:0] BUILD_VALUE = {
    8'(NUM_LANE), 4'(AXI_DW / 32), 4'(NUM_CAR), 8'(NUM_LAYER), 8'(NUM_ANT)
  };

  // IRQ_STATUS and IRQ_ENABLE have bits only for the carriers of the build.
  localparam logic [IRQ_W-1:0] IRQ_MASK = IRQ_W'({3{8'((1 << NUM_CAR) - 1)}});

  // WRITE CHANNELS
  logic        aw_full_q;
  logic [15:0] aw_addr_q;
  logic        w_full_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic        b_valid_q;
  logic [ 1:0] b_resp_q;
  logic        write_fire;
  logic        write_mapped;

  // The readies are gated by the reset itself, so nothing is taken while rst_ni is low.
  assign s_axil_awready_o = rst_ni && !aw_full_q;
  assign s_axil_wready_o  = rst_ni && !w_full_q;
  assign write_fire       = aw_full_q && w_full_q && !b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (write_fire) begin
        aw_full_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (write_fire) begin
        w_full_q <= 1'b0;
      end
      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;

  // READ CHANNEL
  logic        ar_full_q;
  logic [15:0] ar_addr_q;
  logic        r_valid_q;
  logic [31:0] r_data_q;
  logic [ 1:0] r_resp_q;
  logic        read_fire;
  logic [31:0] read_data;
  logic        read_mapped;

  assign s_axil_arready_o = rst_ni && !ar_full_q;
  assign read_fire        = ar_full_q && !r_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (read_fire) begin
        ar_full_q <= 1'b0;
      end
      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_mapped ? read_data : '0;
        r_resp_q  <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o  = r_data_q;
  assign s_axil_rresp_o  = r_resp_q;

  // ADDRESS DECODE
  logic [ BLOCK_W-1:0] wr_block;
  logic [OFFSET_W-1:0] wr_offset;
  logic [ BLOCK_W-1:0] rd_block;
  logic [OFFSET_W-1:0] rd_offset;
  logic                wr_global;
  logic                rd_global;
  logic [   IRQ_W-1:0] wr_mask;

  assign wr_block  = aw_addr_q[15:OFFSET_W];
  assign wr_offset = {aw_addr_q[OFFSET_W-1:2], 2'b00};
  assign rd_block  = ar_addr_q[15:OFFSET_W];
  assign rd_offset = {ar_addr_q[OFFSET_W-1:2], 2'b00};
  assign wr_global = write_fire && (wr_block == '0);
  assign rd_global = (rd_block == '0);
  assign wr_mask   = {{8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  // TIME
  // The count is held as two halves so that no path carries through 32 bits. The upper half
  // steps on a flag registered one cycle ahead, set while the lower half is all ones, so
  // {time_high_q, time_low_q} is the plain count in every cycle.
  localparam int unsigned TIME_HALF_W = 16;
  localparam logic [TIME_HALF_W-1:0] TIME_LOW_BEFORE_LAST = {{(TIME_HALF_W - 1) {1'b1}}, 1'b0};

  logic [TIME_HALF_W-1:0] time_low_q;
  logic [TIME_HALF_W-1:0] time_high_q;
  logic                   time_low_last_q;  // time_low_q is all ones
  logic [           31:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_low_q      <= '0;
      time_high_q     <= '0;
      time_low_last_q <= 1'b0;
    end else begin
      time_low_q      <= time_low_q + TIME_HALF_W'(1);
      time_high_q     <= time_high_q + TIME_HALF_W'(time_low_last_q);
      time_low_last_q <= (time_low_q == TIME_LOW_BEFORE_LAST);
    end
  end

  assign time_q = {time_high_q, time_low_q};
  assign time_o = time_q;

  // RESULT EVENTS
  // A result is registered before it reaches the carrier blocks, to keep the input off the
  // record's wide subband select. A record shows a result one cycle after its event.
  logic     res_valid_q;
  res_evt_t res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_q       <= '0;
    end else begin
      res_valid_q <= res_valid_i;
      res_q       <= res_i;
    end
  end

  // CARRIER BLOCKS
  logic [NUM_CAR-1:0] car_wr_mapped;
  logic [NUM_CAR-1:0] car_rd_mapped;
  logic [       31:0] car_rd_data   [NUM_CAR];
  logic [NUM_CAR-1:0] irq_commit;
  logic [NUM_CAR-1:0] irq_stale;
  logic [NUM_CAR-1:0] irq_error;

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    logic car_take;
    logic car_res;
    logic car_end;

    assign car_take = job_take_valid_i && (job_take_i.car == car_t'(car));
    assign car_res  = res_valid_q && (res_q.car == car_t'(car));
    assign car_end  = job_end_valid_i[car];

    bzf_regs_car #(
        .OFFSET_W(OFFSET_W)
    ) u_car (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_en_i         (write_fire && (wr_block == BLOCK_W'(car + 1))),
      .wr_offset_i     (wr_offset),
      .wr_data_i       (w_data_q),
      .wr_strb_i       (w_strb_q),
      .wr_mapped_o     (car_wr_mapped[car]),
      .rd_offset_i     (rd_offset),
      .rd_data_o       (car_rd_data[car]),
      .rd_mapped_o     (car_rd_mapped[car]),
      .cfg_o           (cfg_o[car]),
      .win_commit_o    (win_commit_o[car]),
      .ring_valid_o    (ring_valid_o[car]),
      .ring_desc_o     (ring_desc_o[car]),
      .ring_pop_i      (ring_pop_i[car]),
      .ring_flush_i    (ring_flush_i[car]),
      .job_take_valid_i(car_take),
      .job_take_jslot_i(job_take_i.jslot),
      .job_take_tag_i  (job_take_i.tag),
      .res_valid_i     (car_res),
      .res_i           (res_q),
      .job_end_valid_i (car_end),
      .job_end_i       (job_end_i[car]),
      .sched_status_i  (sched_status_i[car]),
      .commit_pending_i(commit_pending_i[car]),
      .bank_sel_i      (bank_sel_i[car]),
      .quiet_i         (fetch_quiet_i[car] && wr_quiet_i[car]),
      .err_i           (err_sched_i[car] | err_fetch_i[car] | err_wr_i[car]),
      .irq_commit_o    (irq_commit[car]),
      .irq_stale_o     (irq_stale[car]),
      .irq_error_o     (irq_error[car])
    );
  end

  // INTERRUPTS
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_q;

  assign irq_events = {8'(irq_error), 8'(irq_stale), 8'(irq_commit)};
  assign irq_clear  = (wr_global && (wr_offset == OFS_IRQ_STATUS)) ? w_data_q[IRQ_W-1:0] & wr_mask
                                                                     : '0;

  always_comb begin
    irq_status_d = ((irq_status_q & ~irq_clear) | irq_events) & IRQ_MASK;
    irq_enable_d = irq_enable_q;
    if (wr_global && (wr_offset == OFS_IRQ_ENABLE)) begin
      irq_enable_d = ((irq_enable_q & ~wr_mask) | (w_data_q[IRQ_W-1:0] & wr_mask)) & IRQ_MASK;
    end
  end

  // irq_o is registered from the next state, so it follows IRQ_STATUS & IRQ_ENABLE without a cycle of lag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // READ AND WRITE MUX
  always_comb begin
    read_data   = '0;
    read_mapped = 1'b0;
    if (rd_global) begin
      read_mapped = 1'b1;
      case (rd_offset)
        OFS_ID:         read_data = ID_VALUE;
        OFS_BUILD:      read_data = BUILD_VALUE;
        OFS_TIME:       read_data = time_q;
        OFS_IRQ_STATUS: read_data = 32'(irq_status_q);
        OFS_IRQ_ENABLE: read_data = 32'(irq_enable_q);
        default:        read_mapped = 1'b0;
      endcase
    end
    for (int car = 0; car < NUM_CAR; car++) begin
      if (rd_block == BLOCK_W'(car + 1)) begin
        read_data   = car_rd_data[car];
        read_mapped = car_rd_mapped[car];
      end
    end
  end

  always_comb begin
    write_mapped = 1'b0;
    if (wr_block == '0) begin
      write_mapped = (wr_offset == OFS_ID) || (wr_offset == OFS_BUILD) || (wr_offset == OFS_TIME)
                  || (wr_offset == OFS_IRQ_STATUS) || (wr_offset == OFS_IRQ_ENABLE);
    end
    for (int car = 0; car < NUM_CAR; car++) begin
      if (wr_block == BLOCK_W'(car + 1)) begin
        write_mapped = car_wr_mapped[car];
      end
    end
  end

  // ASSERTIONS
  `BZF_ASSERT_HANDSHAKE(a_axil_aw, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `BZF_ASSERT_HANDSHAKE(a_axil_w, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i
                        })
  `BZF_ASSERT_HANDSHAKE(a_axil_ar, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `BZF_ASSERT_HANDSHAKE(a_axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `BZF_ASSERT_HANDSHAKE(a_axil_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o
                        })
  `BZF_ASSERT(a_b_after_write, $rose(s_axil_bvalid_o) |-> $past(write_fire))
  `BZF_ASSERT(a_r_after_read, $rose(s_axil_rvalid_o) |-> $past(read_fire))
  `BZF_ASSERT(a_irq_matches, irq_o == |(irq_status_q & irq_enable_q))
  `BZF_ASSERT(a_time_low_last, time_low_last_q == (&time_low_q))
  `BZF_ASSERT(a_time_step, $past(rst_ni) |-> (time_q == $past(time_q) + 32'd1))
  `BZF_ASSERT_KNOWN(a_axil_valid_known, {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o,
                                         s_axil_arready_o, s_axil_rvalid_o})

  // FORMAL FORMS
`ifdef FORMAL
  logic [31:0] formal_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_time_q <= '0;
    end else begin
      formal_time_q <= formal_time_q + 32'd1;
    end
  end

  f_time_low_last :
  assert property (@(posedge clk_i) !rst_ni || (time_low_last_q == (&time_low_q)));
  f_time_plain_count :
  assert property (@(posedge clk_i) !rst_ni || (time_q == formal_time_q));
`endif

  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i, aw_addr_q[1:0], ar_addr_q[1:0]};

endmodule
