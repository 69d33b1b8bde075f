// Burst selection, address and window check, and issue on the AXI4 read address channel.
module bzf_fetch_issue
  import bzf_pkg::*;
  import bzf_cfg_pkg::*;
  import bzf_fetch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input cfg_table_t               cfg_i,
  input logic       [NUM_CAR-1:0] win_commit_i,

  // fill table
  input  job_t  [NUM_CTX-1:0] fill_job_i,
  input  sub_t  [NUM_CTX-1:0] sub_i,
  input  step_t [NUM_CTX-1:0] next_i,
  input  logic  [NUM_CTX-1:0] eligible_i,
  input  logic  [NUM_CTX-1:0] stopped_i,
  input  logic                fill_take_i,
  input  ctx_t                fill_ctx_i,
  output logic                sel_fire_o,   // a burst of sel_ctx_o is selected
  output ctx_t                sel_ctx_o,

  // candidate burst
  input  logic   [OUT_W-1:0] outstanding_i,
  output burst_t             cand_o,
  output car_t               cand_car_o,
  output logic               cand_load_o,        // issued and entered in the burst order
  output logic               cand_drop_o,
  output logic               cand_window_fail_o,

  // AXI4 read address channel
  output logic                m_axi_arvalid_o,
  input  logic                m_axi_arready_i,
  output logic [AXI_ID_W-1:0] m_axi_arid_o,
  output logic [  ADDR_W-1:0] m_axi_araddr_o,
  output logic [         7:0] m_axi_arlen_o,
  output logic [         2:0] m_axi_arsize_o,
  output logic [         1:0] m_axi_arburst_o,
  output logic                m_axi_arlock_o,
  output logic [         3:0] m_axi_arcache_o,
  output logic [         2:0] m_axi_arprot_o
);

  `include "bzf_assert.svh"

  localparam int unsigned SUB_BYTES_W = $clog2(SUB_BYTES);
  localparam int unsigned BURST_BYTES_W = $clog2(BURST_BYTES);
  localparam logic [2:0] AR_SIZE = 3'(BEAT_OFS_W);
  localparam logic [7:0] H_LEN = 8'(BURST_MAX - 1);

  // OLDEST FILL PER CARRIER
  logic [NUM_CAR-1:0][CTX_PER_CAR-1:0][CTX_PER_CAR-1:0] older_q;  // [car][a][b]: a before b
  logic [NUM_CAR-1:0]                                   car_req;
  logic [NUM_CAR-1:0][    LOCAL_W-1:0]                  car_pick;

  always_comb begin
    car_req  = '0;
    car_pick = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      for (int local_ctx = 0; local_ctx < CTX_PER_CAR; local_ctx++) begin
        automatic logic blocked = 1'b0;
        for (int other = 0; other < CTX_PER_CAR; other++) begin
          blocked |= eligible_i[car*CTX_PER_CAR+other] && older_q[car][other][local_ctx];
        end
        if (eligible_i[car*CTX_PER_CAR+local_ctx] && !blocked) begin
          car_req[car]  = 1'b1;
          car_pick[car] = LOCAL_W'(local_ctx);
        end
      end
    end
  end

  // BURST SELECTION, round robin between carriers
  logic                 cand_valid_q;
  burst_t               cand_q;
  addr_t                cand_addr_q;
  logic                 pick_valid_q;
  ctx_t                 pick_ctx_q;
  step_t                pick_step_q;
  logic                 pick_move;
  logic                 part_valid_q;
  logic                 part_move;
  // The arbiter's index output is used, so its one-hot grant is left open.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [NUM_CAR-1:0] sel_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  car_t                 sel_car;
  logic                 sel_any;
  logic                 sel_fire;
  ctx_t                 sel_ctx;

  assign part_move = part_valid_q && !cand_valid_q;
  assign pick_move = pick_valid_q && (!part_valid_q || part_move);
  assign sel_fire  = sel_any && (!pick_valid_q || pick_move);

  bzf_rr_arb #(
      .N(NUM_CAR)
  ) u_car_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (car_req),
    .accept_i   (sel_fire),
    .gnt_o      (sel_gnt),
    .gnt_idx_o  (sel_car),
    .gnt_valid_o(sel_any)
  );

  assign sel_ctx = ctx_t'({sel_car, car_pick[sel_car]});

  // The arbitration, the job table select and the address adder each take a cycle of their
  // own. A burst whose fill has stopped still moves on and is dropped at the candidate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_ctx_q   <= '0;
      pick_step_q  <= '0;
    end else if (sel_fire) begin
      pick_valid_q <= 1'b1;
      pick_ctx_q   <= sel_ctx;
      pick_step_q  <= next_i[sel_ctx];
    end else if (pick_move) begin
      pick_valid_q <= 1'b0;
    end
  end

  // BURST ADDRESS PARTS
  localparam int unsigned PART_W = SUB_W + $clog2(SUB_BYTES);
  localparam int unsigned HIGH_W = ADDR_W - PART_W;
  localparam int unsigned PAGE_OFS_W = 12;
  localparam int unsigned MID_W = PART_W - PAGE_OFS_W;

  typedef logic [HIGH_W-1:0] high_t;

  ctx_t                 part_ctx_q;
  step_t                part_step_q;
  logic                 part_exp_q;
  high_t                part_high_q;  // upper bits of the H or exponent table base
  logic  [   MID_W-1:0] part_mid_base_q;
  logic  [   MID_W-1:0] part_mid_offset_q;
  logic  [PAGE_OFS_W:0] part_page_q;  // page offset of the base plus the offset, with carry
  page_t                part_win_base_q;
  page_t                part_win_limit_q;
  logic                 pick_exp;
  addr_t                pick_base;

  logic  [  PART_W-1:0] pick_offset;

  assign pick_exp  = (pick_step_q == step_t'(H_BURSTS));
  assign pick_base = pick_exp ? fill_job_i[pick_ctx_q].exp_base : fill_job_i[pick_ctx_q].h_base;

  // Subband and burst sizes are powers of two, so the offset is a concatenation.
  always_comb begin
    if (pick_exp) begin
      pick_offset = PART_W'(sub_i[pick_ctx_q]);
    end else begin
      pick_offset = (PART_W'(sub_i[pick_ctx_q]) << SUB_BYTES_W) |
                    (PART_W'(pick_step_q) << BURST_BYTES_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q      <= 1'b0;
      part_ctx_q        <= '0;
      part_step_q       <= '0;
      part_exp_q        <= 1'b0;
      part_high_q       <= '0;
      part_mid_base_q   <= '0;
      part_mid_offset_q <= '0;
      part_page_q       <= '0;
      part_win_base_q   <= '0;
      part_win_limit_q  <= '0;
    end else if (pick_move) begin
      part_valid_q      <= 1'b1;
      part_ctx_q        <= pick_ctx_q;
      part_step_q       <= pick_step_q;
      part_exp_q        <= pick_exp;
      part_high_q       <= pick_base[ADDR_W-1:PART_W];
      part_mid_base_q   <= pick_base[PART_W-1:PAGE_OFS_W];
      part_mid_offset_q <= pick_offset[PART_W-1:PAGE_OFS_W];
      part_page_q       <= {1'b0, pick_base[PAGE_OFS_W-1:0]} + {1'b0, pick_offset[PAGE_OFS_W-1:0]};
      part_win_base_q   <= fill_job_i[pick_ctx_q].win_base;
      part_win_limit_q  <= fill_job_i[pick_ctx_q].win_limit;
    end else if (part_move) begin
      part_valid_q <= 1'b0;
    end
  end

  // The offset add is split at the page boundary, the page offset at the pick and the rest
  // here, with a carry select into the upper bits.
  logic  [MID_W:0] part_mid_sum;
  high_t           part_high_next;
  addr_t           part_addr;

  assign part_mid_sum = {1'b0, part_mid_base_q} + {1'b0, part_mid_offset_q} +
                        (MID_W + 1)'(part_page_q[PAGE_OFS_W]);
  assign part_high_next = part_high_q + high_t'(1);
  assign part_addr = {
    part_mid_sum[MID_W] ? part_high_next : part_high_q,
    part_mid_sum[MID_W-1:0],
    part_page_q[PAGE_OFS_W-1:0]
  };

  // WINDOW CHECK AND ISSUE
  logic            ar_valid_q;
  addr_t           ar_addr_q;
  logic     [ 7:0] ar_len_q;
  logic            ar_fresh_q;  // first cycle of a burst on AR
  car_t            cand_car;
  job_t            cand_job;
  car_cfg_t        cand_cfg;
  logic     [12:0] cand_bytes;
  logic            cand_dead;
  logic            cand_in_window;
  logic            cand_window_fail;
  logic            cand_drop;
  logic            cand_load;
  logic            ar_free;

  // PAGE COMPARES IN TWO HALVES
  localparam int unsigned PAGE_HALF = PAGE_W / 2;

  typedef struct packed {
    logic lt_high;
    logic eq_high;
    logic lt_low;
  } page_cmp_t;

  typedef struct packed {
    page_cmp_t job_base;
    page_cmp_t cfg_base;
    page_cmp_t job_limit;
    page_cmp_t cfg_limit;
    logic      fits;       // the burst stays inside its 4 KiB page
  } window_parts_t;

  function automatic page_cmp_t page_cmp(page_t a, page_t b);
    page_cmp_t result;
    result.lt_high = a[PAGE_W-1:PAGE_HALF] < b[PAGE_W-1:PAGE_HALF];
    result.eq_high = a[PAGE_W-1:PAGE_HALF] == b[PAGE_W-1:PAGE_HALF];
    result.lt_low  = a[PAGE_HALF-1:0] < b[PAGE_HALF-1:0];
    return result;
  endfunction

  function automatic logic page_lt(page_cmp_t cmp);
    return cmp.lt_high || (cmp.eq_high && cmp.lt_low);
  endfunction

  // WINDOW CHECK
  // The check runs in two registered steps and the burst issues from the cycle after. A
  // burst that stays inside one 4 KiB page lies in a page-aligned window exactly when its page
  // does, so pages are compared. A burst that would cross a page counts as outside, which
  // never happens for a job that passed intake. A commit of the carrier's window discards the
  // check, so that a burst checked against the old window is never issued after the commit
  // cycle, where quiet_o would not count it.
  logic          cand_parts_valid_q;
  window_parts_t cand_parts_q;
  window_parts_t cand_parts;
  logic          cand_checked_q;
  logic          cand_in_window_q;
  page_t         cand_win_base_q;  // the job's own window
  page_t         cand_win_limit_q;
  page_t         cand_page;

  assign cand_car   = ctx_car(cand_q.ctx);
  assign cand_job   = fill_job_i[cand_q.ctx];
  assign cand_cfg   = cfg_i[cand_car];
  assign cand_bytes = cand_q.exp ? 13'(BEAT_BYTES) : 13'(BURST_BYTES);
  assign cand_dead  = stopped_i[cand_q.ctx];
  assign cand_page  = cand_addr_q[ADDR_W-1:12];

  always_comb begin
    cand_parts.job_base  = page_cmp(cand_page, cand_win_base_q);
    cand_parts.cfg_base  = page_cmp(cand_page, cand_cfg.win_base);
    cand_parts.job_limit = page_cmp(cand_page, cand_win_limit_q);
    cand_parts.cfg_limit = page_cmp(cand_page, cand_cfg.win_limit);
    cand_parts.fits      = (13'(cand_addr_q[11:0]) + cand_bytes) <= 13'd4096;
  end

  assign cand_in_window = !page_lt(
      cand_parts_q.job_base
  ) && !page_lt(
      cand_parts_q.cfg_base
  ) && page_lt(
      cand_parts_q.job_limit
  ) && page_lt(
      cand_parts_q.cfg_limit
  ) && cand_parts_q.fits;
  assign cand_window_fail = cand_valid_q && cand_checked_q && !cand_dead && !cand_in_window_q;
  assign cand_drop = cand_valid_q && (cand_dead || (cand_checked_q && !cand_in_window_q));
  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign cand_load        = cand_valid_q && cand_checked_q && cand_in_window_q && !cand_dead &&
                            ar_free && (outstanding_i < OUT_W'(RD_OUTSTANDING));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_parts_valid_q <= 1'b0;
      cand_parts_q       <= '0;
      cand_checked_q     <= 1'b0;
      cand_in_window_q   <= 1'b0;
    end else if (part_move || win_commit_i[cand_car]) begin
      cand_parts_valid_q <= 1'b0;
      cand_checked_q     <= 1'b0;
    end else if (cand_valid_q && !cand_parts_valid_q) begin
      cand_parts_valid_q <= 1'b1;
      cand_parts_q       <= cand_parts;
    end else if (cand_valid_q && !cand_checked_q) begin
      cand_checked_q   <= 1'b1;
      cand_in_window_q <= cand_in_window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q     <= 1'b0;
      cand_q           <= '0;
      cand_addr_q      <= '0;
      cand_win_base_q  <= '0;
      cand_win_limit_q <= '0;
    end else if (part_move) begin
      cand_valid_q     <= 1'b1;
      cand_win_base_q  <= part_win_base_q;
      cand_win_limit_q <= part_win_limit_q;
      cand_q.ctx       <= part_ctx_q;
      cand_q.exp       <= part_exp_q;
      cand_q.step      <= part_step_q;
      cand_q.ofs       <= part_addr[BEAT_OFS_W-1:0];
      cand_addr_q      <= part_exp_q ? {part_addr[ADDR_W-1:BEAT_OFS_W], BEAT_OFS_W'(0)} : part_addr;
    end else if (cand_drop || cand_load) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
      ar_fresh_q <= 1'b0;
    end else begin
      ar_fresh_q <= cand_load;
      if (cand_load) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= cand_addr_q;
        ar_len_q   <= cand_q.exp ? 8'd0 : H_LEN;
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = ar_len_q;
  assign m_axi_arsize_o  = AR_SIZE;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;

  // AGE ORDER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (fill_take_i) begin
      for (int local_ctx = 0; local_ctx < CTX_PER_CAR; local_ctx++) begin
        older_q[ctx_car(fill_ctx_i)][fill_ctx_i[LOCAL_W-1:0]][local_ctx] <= 1'b0;
        older_q[ctx_car(
            fill_ctx_i
        )][local_ctx][fill_ctx_i[LOCAL_W-1:0]] <= (local_ctx != int'(fill_ctx_i[LOCAL_W-1:0]));
      end
    end
  end

  // OUTPUTS
  assign sel_fire_o         = sel_fire;
  assign sel_ctx_o          = sel_ctx;
  assign cand_o             = cand_q;
  assign cand_car_o         = cand_car;
  assign cand_load_o        = cand_load;
  assign cand_drop_o        = cand_drop;
  assign cand_window_fail_o = cand_window_fail;

  // CHECKS
  logic [ADDR_W:0] ar_bytes;

  assign ar_bytes = ((ADDR_W + 1)'(m_axi_arlen_o) + (ADDR_W + 1)'(1)) << BEAT_OFS_W;

  `BZF_ASSERT_INIT(a_offset_sizes_power_of_two,
                   (SUB_BYTES == (1 << SUB_BYTES_W)) && (BURST_BYTES == (1 << BURST_BYTES_W)))
  `BZF_ASSERT_KNOWN(a_arvalid_known, m_axi_arvalid_o)
  `BZF_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o, m_axi_arlen_o,
                                                                 m_axi_arsize_o, m_axi_arburst_o})
  `BZF_ASSERT(
      a_ar_4k,
      m_axi_arvalid_o |-> ((ADDR_W + 1)'(m_axi_araddr_o[11:0]) + ar_bytes <= (ADDR_W + 1)'(4096)))
  `BZF_ASSERT(a_ar_in_window, ar_fresh_q |-> job_range_ok(m_axi_araddr_o, ar_bytes,
                                                          $past(cand_job), $past(cand_cfg)))

endmodule
