// Complex MAC array shared by the Gram, series and product passes.
module bzf_array
  import bzf_cfg_pkg::*;
  import bzf_pkg::*;
  import bzf_array_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // PASS ARBITRATION
  input  logic [ARR_CLIENTS-1:0] pass_req_i,
  input  age_t [ARR_CLIENTS-1:0] pass_age_i,
  output logic [ARR_CLIENTS-1:0] pass_gnt_o,
  input  logic [ARR_CLIENTS-1:0] pass_done_i,

  // ISSUE
  input  logic       [ARR_CLIENTS-1:0] issue_valid_i,
  input  arr_issue_t [ARR_CLIENTS-1:0] issue_i,
  output logic                         issue_ready_o,
  output logic                         issue_fire_o,

  // RESULTS
  output logic          [ARR_CLIENTS-1:0] tree_valid_o,
  output arr_tree_res_t                   tree_o,
  output logic          [ARR_CLIENTS-1:0] lane_valid_o,
  input  logic          [ARR_CLIENTS-1:0] lane_ready_i,
  output arr_lane_res_t                   lane_o
);

  `include "bzf_assert.svh"

  // LATENCY
  // A lane result is offered LANE_LATENCY cycles (7) after the issue transfer
  // that carries last, and a tree result TREE_LATENCY cycles (8 + log2 L) after
  // it. The operand registers of the lanes, the carry-save products and the
  // complex product come first. Lane mode then shifts, accumulates, settles
  // the accumulator carry and loads the holding register. Tree mode has one
  // register per tree level and two for the root add, then accumulates,
  // settles the accumulator carry and registers the output.

  logic                            owner_valid;
  client_t                         owner;
  logic                            port_take;
  logic                            skid_valid_q;  // a held lane-mode last waits here
  arr_issue_t                      skid_q;
  logic                            skid_done_q;
  logic                            skid_valid_d;
  logic                            ready_q;  // low in reset and while the skid register is full
  arr_issue_t                      issue_sel;
  logic                            issue_sel_valid;
  logic                            issue_sel_done;
  logic                            issue_lane_last;
  logic                            fire;
  logic                            pass_end;

  arr_ctrl_t                       operand_ctrl_q;
  arr_ctrl_t                       product_ctrl_q;
  arr_ctrl_t                       combine_ctrl_q;
  arr_ctrl_t                       shift_ctrl_q;
  lane_prods_t                     lane_prod;
  lane_sums_t                      lane_sum;

  logic                            lane_busy_q;  // a lane-mode result is in flight or held
  logic                            hold_valid_q;
  client_t                         hold_client_q;
  tag_t                            hold_tag_q;
  lane_sums_t                      hold_sums_q;
  logic                            hold_load;
  logic                            hold_take;

  arr_ctrl_t                       tree_in_ctrl;
  arr_ctrl_t                       tree_out_ctrl;
  logic                            tree_first_re;
  logic                            tree_first_im;
  logic signed   [     TREE_W-1:0] tree_sum_re;
  logic signed   [     TREE_W-1:0] tree_sum_im;
  cplx_acc_t                       tree_acc_sum;
  logic          [ARR_CLIENTS-1:0] tree_valid_q;
  arr_tree_res_t                   tree_res_q;

  // The whole control word is piped to the last stages, where only some of its
  // fields are read. Synthesis removes the others.
  /* verilator lint_off UNUSEDSIGNAL */
  arr_ctrl_t                       lane_acc_ctrl_q;
  arr_ctrl_t                       lane_settle_ctrl_q;
  arr_ctrl_t                       tree_acc_ctrl_q;
  arr_ctrl_t                       tree_settle_ctrl_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // PASS ARBITER
  bzf_array_arb u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pass_req_i   (pass_req_i),
    .pass_age_i   (pass_age_i),
    .pass_end_i   (pass_end),
    .pass_gnt_o   (pass_gnt_o),
    .owner_valid_o(owner_valid),
    .owner_o      (owner)
  );

  // CLIENT VECTORS
  // The client inputs are padded to every value of client_t, so that a select
  // by the owner or by the holding client stays in bounds.
  arr_issue_t [CLIENT_SLOTS-1:0] issue_pad;
  logic       [CLIENT_SLOTS-1:0] issue_valid_pad;
  logic       [CLIENT_SLOTS-1:0] pass_done_pad;
  logic       [CLIENT_SLOTS-1:0] lane_ready_pad;

  for (genvar client = 0; client < CLIENT_SLOTS; client++) begin : g_client_pad
    if (client < ARR_CLIENTS) begin : g_client
      assign issue_pad[client]       = issue_i[client];
      assign issue_valid_pad[client] = issue_valid_i[client];
      assign pass_done_pad[client]   = pass_done_i[client];
      assign lane_ready_pad[client]  = lane_ready_i[client];
    end else begin : g_pad
      assign issue_pad[client]       = '0;
      assign issue_valid_pad[client] = 1'b0;
      assign pass_done_pad[client]   = 1'b0;
      assign lane_ready_pad[client]  = 1'b0;
    end
  end

  // ISSUE SKID
  // The ready comes straight from a register, so no path runs from a client's issue back to a
  // client's ready. An issue is taken whenever the skid register is empty. A lane-mode last
  // that meets a lane result still in flight or in the holding register waits in the skid
  // register, because the holding register is the only place its sums can go, and the ready
  // is low while it waits. Other issues are never held back.
  always_comb begin
    skid_valid_d = skid_valid_q;
    if (!skid_valid_q) begin
      skid_valid_d = port_take && !fire;
    end else if (fire) begin
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_done_q  <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
      if (!skid_valid_q) begin
        skid_done_q <= pass_done_pad[owner];
      end
    end
  end

  assign issue_ready_o = ready_q;
  assign port_take     = owner_valid && issue_valid_pad[owner] && ready_q;

  // The skid register loads every issue at the port while it is empty, so its load enable
  // is a register and not the issue's own valid.
  always_ff @(posedge clk_i) begin
    if (!skid_valid_q) begin
      skid_q <= issue_pad[owner];
    end
  end

  // ISSUE SELECT
  assign issue_sel       = skid_valid_q ? skid_q : issue_pad[owner];
  assign issue_sel_valid = skid_valid_q || port_take;
  assign issue_sel_done  = skid_valid_q ? skid_done_q : pass_done_pad[owner];
  assign issue_lane_last = (issue_sel.mode == ARR_LANE) && issue_sel.last;
  assign fire            = issue_sel_valid && !(issue_lane_last && lane_busy_q);
  assign pass_end        = fire && issue_sel_done;
  assign issue_fire_o    = fire;

  // OPERAND STAGE CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_ctrl_q <= '0;
    end else begin
      operand_ctrl_q.valid  <= fire;
      operand_ctrl_q.mode   <= issue_sel.mode;
      operand_ctrl_q.first  <= issue_sel.first;
      operand_ctrl_q.last   <= issue_sel.last;
      operand_ctrl_q.shift  <= issue_sel.shift;
      operand_ctrl_q.tag    <= issue_sel.tag;
      operand_ctrl_q.client <= owner;
    end
  end

  // CONTROL PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_ctrl_q  <= '0;
      combine_ctrl_q  <= '0;
      shift_ctrl_q    <= '0;
      lane_acc_ctrl_q <= '0;
      lane_settle_ctrl_q <= '0;
    end else begin
      product_ctrl_q     <= operand_ctrl_q;
      combine_ctrl_q     <= product_ctrl_q;
      shift_ctrl_q       <= combine_ctrl_q;
      shift_ctrl_q.valid <= combine_ctrl_q.valid && (combine_ctrl_q.mode == ARR_LANE);
      lane_acc_ctrl_q    <= shift_ctrl_q;
      lane_settle_ctrl_q <= lane_acc_ctrl_q;
    end
  end

  // LANES
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
    bzf_array_lane u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .a_i         (issue_sel.a[lane]),
      .b_i         (issue_sel.b[lane]),
      .mult_en_i   (operand_ctrl_q.valid),
      .combine_en_i(product_ctrl_q.valid),
      .shift_en_i  (combine_ctrl_q.valid && (combine_ctrl_q.mode == ARR_LANE)),
      .shift_i     (combine_ctrl_q.shift),
      .acc_en_i    (shift_ctrl_q.valid),
      .acc_first_i (shift_ctrl_q.first),
      .prod_o      (lane_prod[lane]),
      .sum_o       (lane_sum[lane])
    );
  end

  // HOLDING REGISTER
  assign hold_load = lane_settle_ctrl_q.valid && lane_settle_ctrl_q.last;
  assign hold_take = hold_valid_q && lane_ready_pad[hold_client_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_busy_q   <= 1'b0;
      hold_valid_q  <= 1'b0;
      hold_client_q <= '0;
      hold_tag_q    <= '0;
    end else begin
      if (fire && issue_lane_last) begin
        lane_busy_q <= 1'b1;
      end else if (hold_take) begin
        lane_busy_q <= 1'b0;
      end
      if (hold_load) begin
        hold_valid_q  <= 1'b1;
        hold_client_q <= lane_settle_ctrl_q.client;
        hold_tag_q    <= lane_settle_ctrl_q.tag;
      end else if (hold_take) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_sums_q <= lane_sum;
    end
  end

  always_comb begin
    for (int unsigned client = 0; client < ARR_CLIENTS; client++) begin
      lane_valid_o[client] = hold_valid_q && (hold_client_q == client_t'(client));
    end
  end

  assign lane_o.tag  = hold_tag_q;
  assign lane_o.sums = hold_sums_q;

  // ADDER TREE
  always_comb begin
    tree_in_ctrl       = combine_ctrl_q;
    tree_in_ctrl.valid = combine_ctrl_q.valid && (combine_ctrl_q.mode == ARR_TREE);
  end

  bzf_array_tree u_tree (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ctrl_i    (tree_in_ctrl),
    .prod_i    (lane_prod),
    .ctrl_o    (tree_out_ctrl),
    .first_re_o(tree_first_re),
    .first_im_o(tree_first_im),
    .sum_re_o  (tree_sum_re),
    .sum_im_o  (tree_sum_im)
  );

  // TREE ACCUMULATOR
  bzf_array_acc #(
      .VALUE_W(TREE_W)
  ) u_tree_acc_re (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (tree_out_ctrl.valid),
    .first_i(tree_first_re),
    .value_i(tree_sum_re),
    .sum_o  (tree_acc_sum.re)
  );

  bzf_array_acc #(
      .VALUE_W(TREE_W)
  ) u_tree_acc_im (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (tree_out_ctrl.valid),
    .first_i(tree_first_im),
    .value_i(tree_sum_im),
    .sum_o  (tree_acc_sum.im)
  );

  // TREE OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_acc_ctrl_q    <= '0;
      tree_settle_ctrl_q <= '0;
      tree_valid_q       <= '0;
    end else begin
      tree_acc_ctrl_q    <= tree_out_ctrl;
      tree_settle_ctrl_q <= tree_acc_ctrl_q;
      for (int unsigned client = 0; client < ARR_CLIENTS; client++) begin
        tree_valid_q[client] <= tree_settle_ctrl_q.valid && tree_settle_ctrl_q.last &&
                                (tree_settle_ctrl_q.client == client_t'(client));
      end
    end
  end

  // The result is written whole, because Verible does not parse a write to a
  // field named sum.
  always_ff @(posedge clk_i) begin
    if (tree_settle_ctrl_q.valid && tree_settle_ctrl_q.last) begin
      tree_res_q <= {tree_settle_ctrl_q.tag, tree_acc_sum};
    end
  end

  assign tree_valid_o = tree_valid_q;
  assign tree_o       = tree_res_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ARR_CLIENTS-1:0] tree_last_fire;
  logic [ARR_CLIENTS-1:0] lane_last_fire;
  logic                   tree_open_q;  // a tree-mode sum has started and not ended
  logic                   lane_open_q;

  always_comb begin
    for (int unsigned client = 0; client < ARR_CLIENTS; client++) begin
      automatic logic last_here = fire && issue_sel.last && (owner == client_t'(client));
      tree_last_fire[client] = last_here && (issue_sel.mode == ARR_TREE);
      lane_last_fire[client] = last_here && (issue_sel.mode != ARR_TREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_open_q <= 1'b0;
      lane_open_q <= 1'b0;
    end else if (fire) begin
      if (issue_sel.mode == ARR_TREE) begin
        tree_open_q <= !issue_sel.last;
      end else begin
        lane_open_q <= !issue_sel.last;
      end
    end
  end

  `BZF_ASSERT(a_owner_range, owner_valid |-> (32'(owner) < ARR_CLIENTS))
  `BZF_ASSERT(a_hold_client_range, hold_valid_q |-> (32'(hold_client_q) < ARR_CLIENTS))
  `BZF_ASSERT(
      a_tree_client_range,
      tree_settle_ctrl_q.valid && tree_settle_ctrl_q.last |-> (32'(tree_settle_ctrl_q.client) < ARR_CLIENTS))
  `BZF_ASSERT(a_issue_from_owner, (issue_valid_i & ~pass_gnt_o) == '0)
  `BZF_ASSERT(a_done_with_issue, (pass_done_i & ~(issue_valid_i & pass_gnt_o)) == '0)
  `BZF_ASSERT(a_done_ends_sum, pass_end |-> issue_sel.last)
  `BZF_ASSERT(a_tree_starts_first,
              fire && (issue_sel.mode == ARR_TREE) && !tree_open_q |-> issue_sel.first)
  `BZF_ASSERT(a_lane_starts_first,
              fire && (issue_sel.mode == ARR_LANE) && !lane_open_q |-> issue_sel.first)
  `BZF_ASSERT(a_hold_not_overwritten, hold_load |-> !hold_valid_q || hold_take)
  `BZF_ASSERT(a_lane_last_alone, fire && issue_lane_last |-> !lane_busy_q)
  `BZF_ASSERT(a_issue_known, issue_sel_valid |-> !$isunknown(issue_sel))
  `BZF_ASSERT(a_tree_result_known, (tree_valid_o != '0) |-> !$isunknown(tree_o))
  `BZF_ASSERT(a_lane_result_known, (lane_valid_o != '0) |-> !$isunknown(lane_o))
  `BZF_ASSERT_KNOWN(a_ready_known, issue_ready_o)
  `BZF_ASSERT_KNOWN(a_valid_known, {tree_valid_o, lane_valid_o})

  for (genvar client = 0; client < ARR_CLIENTS; client++) begin : g_client_checks
    `BZF_ASSERT_HANDSHAKE(a_issue, issue_valid_i[client], issue_ready_o, issue_i[client])
    `BZF_ASSERT_HANDSHAKE(a_lane_result, lane_valid_o[client], lane_ready_i[client], lane_o)
    `BZF_ASSERT(a_tree_not_lost, tree_last_fire[client] |-> ##TREE_LATENCY tree_valid_o[client])
    `BZF_ASSERT(a_lane_not_lost, lane_last_fire[client] |-> ##LANE_LATENCY lane_valid_o[client])
    `BZF_COVER(c_tree_result, tree_valid_o[client])
    `BZF_COVER(c_lane_result, lane_valid_o[client] && lane_ready_i[client])
  end

  `BZF_COVER(c_lane_last_held_back, issue_sel_valid && issue_lane_last && lane_busy_q)
  `BZF_COVER(c_skid_released, skid_valid_q && fire)

  // ISSUE SKID
  `BZF_ASSERT(a_skid_holds_lane_last, skid_valid_q |-> (skid_q.mode == ARR_LANE) && skid_q.last)
  `BZF_ASSERT(a_skid_stable, skid_valid_q && !fire |=> skid_valid_q && $stable(skid_q) && $stable
                             (skid_done_q))
  `BZF_ASSERT(a_skid_owner_stays, skid_valid_q |-> owner_valid)
  `BZF_ASSERT(a_ready_when_skid_free, ready_q |-> !skid_valid_q)
  `BZF_ASSERT(a_skid_only_when_held, port_take && !fire |-> issue_lane_last && lane_busy_q)
  `BZF_ASSERT(a_skid_waits_for_hold, skid_valid_q && !lane_busy_q |-> fire)
  `BZF_COVER(c_pass_switch, pass_end && (pass_req_i & ~pass_gnt_o) != '0)
`endif

endmodule
