// Shared pipelined reciprocal and reciprocal square root.
module bzf_recip
  import bzf_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic      [RECIP_CLIENTS-1:0] req_valid_i,
  output logic      [RECIP_CLIENTS-1:0] req_ready_o,
  input  rcp_req_t  [RECIP_CLIENTS-1:0] req_i,
  output logic      [RECIP_CLIENTS-1:0] resp_valid_o,
  output rcp_resp_t                     resp_o
);

  `include "bzf_assert.svh"

  localparam int unsigned CLIENT_W = $clog2(RECIP_CLIENTS);
  localparam int unsigned LZ_W = $clog2(RECIP_W + 1);
  localparam int unsigned EXP_W = RECIP_EXP_W + 2;  // wide enough for every intermediate exponent
  localparam int unsigned SEED_W = 10;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned G_W = RECIP_W + 1;  // g in [1, 4), 17 fraction bits
  localparam int unsigned Y1_W = 17;  // y1 in (0.5, 1), 17 fraction bits
  localparam int unsigned Y2_W = 27;  // y2 in (0.5, 1], 26 fraction bits
  localparam int unsigned D1_W = 14;  // e1 - 1, 19 fraction bits
  localparam int unsigned D2_W = 18;  // e2 - 1, 30 fraction bits
  localparam int unsigned P1_W = 21;  // g y0, 19 fraction bits
  localparam int unsigned P2_W = 28;  // g y1, 26 fraction bits
  localparam int unsigned E1_W = 31;  // e1, 29 fraction bits
  localparam int unsigned E2_W = 46;  // e2, 43 fraction bits
  localparam int unsigned C1_W = SEED_W + 1 + D1_W;
  localparam int unsigned C2_W = 36;
  localparam int unsigned LAST_STAGE = 16;  // stage that feeds the response register

  localparam logic signed [EXP_W-1:0] EXP_MAX = EXP_W'((1 << (RECIP_EXP_W - 1)) - 1);
  localparam logic signed [EXP_W-1:0] EXP_MIN = -EXP_W'(1 << (RECIP_EXP_W - 1));
  localparam logic signed [EXP_W-1:0] MANT_SHIFT = EXP_W'(RECIP_W);
  localparam logic signed [EXP_W-1:0] NORM_SHIFT = EXP_W'(RECIP_W - 1);

  // Products and sums whose low bits or sign copies are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [G_W+SEED_W-1:0] p1_full;
  logic        [  G_W+Y1_W-1:0] p2_full;
  logic signed [      C2_W-1:0] c2_shifted;
  logic        [      Y2_W-1:0] y2_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic                     valid;
    logic [RECIP_CLIENTS-1:0] client;
    tag_t                     tag;
    rcp_op_e                  op;
    logic                     err;     // x not positive
    logic signed [EXP_W-1:0]  exp;     // result exponent unless the rounding carries
  } side_t;

  // ARBITRATION
  // The ready comes straight from a register, so no path runs from a client's request back to
  // any client's ready.
  logic [RECIP_CLIENTS-1:0] ready_q;
  logic [     CLIENT_W-1:0] ready_index_q;
  logic [RECIP_CLIENTS-1:0] take;
  logic                     take_valid;

  bzf_rr_gnt #(
      .N(RECIP_CLIENTS)
  ) u_ready (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_valid_i),
    .gnt_o    (ready_q),
    .gnt_idx_o(ready_index_q)
  );

  assign req_ready_o = ready_q;
  assign take        = ready_q & req_valid_i;
  assign take_valid  = |take;

  // STAGE 0: REQUEST
  logic                         s0_valid_q;
  logic     [RECIP_CLIENTS-1:0] s0_client_q;
  rcp_req_t                     s0_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q  <= 1'b0;
      s0_client_q <= '0;
      s0_req_q    <= '0;
    end else begin
      s0_valid_q  <= take_valid;
      s0_client_q <= take;
      // Taken in every cycle, because an enable would load each client's valid with every bit
      // of the request. Stage 0 data is used only with s0_valid_q.
      s0_req_q    <= req_i[ready_index_q];
    end
  end

  // STAGE 1: NORMALIZE
  logic        [RECIP_W-1:0] magnitude;
  logic        [   LZ_W-1:0] leading_zeros;
  logic                      not_positive;
  logic        [RECIP_W-1:0] norm_q;
  logic signed [  EXP_W-1:0] scale_exp_q;  // x = (norm / 2^17) * 2^scale_exp
  side_t                     s1_side_q;

  assign magnitude    = s0_req_q.mant[RECIP_W-1:0];
  assign not_positive = s0_req_q.mant[RECIP_W] || (magnitude == '0);

  always_comb begin
    leading_zeros = LZ_W'(RECIP_W);
    for (int bit_index = 0; bit_index < RECIP_W; bit_index++) begin
      if (magnitude[bit_index]) begin
        leading_zeros = LZ_W'(RECIP_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_side_q <= '0;
    end else begin
      s1_side_q.valid  <= s0_valid_q;
      s1_side_q.client <= s0_client_q;
      s1_side_q.tag    <= s0_req_q.tag;
      s1_side_q.op     <= s0_req_q.op;
      s1_side_q.err    <= not_positive;
      s1_side_q.exp    <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    norm_q      <= magnitude << leading_zeros;
    scale_exp_q <= EXP_W'(s0_req_q.exp) - $signed(EXP_W'(leading_zeros)) + NORM_SHIFT;
  end

  // STAGE 2: SEED
  logic  [SEED_W-1:0] seed;
  logic               odd_exp;
  logic               rsqrt_odd;
  side_t              s2_side_q;
  logic  [SEED_W-1:0] s2_seed_q;
  logic  [   G_W-1:0] s2_g_q;

  assign odd_exp   = scale_exp_q[0];
  assign rsqrt_odd = (s1_side_q.op == RCP_RSQRT) && odd_exp;

  bzf_recip_table u_table (
    .rsqrt_i(s1_side_q.op == RCP_RSQRT),
    .odd_i  (odd_exp),
    .index_i(norm_q[RECIP_W-2-:INDEX_W]),
    .seed_o (seed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_side_q <= '0;
    end else begin
      s2_side_q <= s1_side_q;
      if (s1_side_q.op == RCP_RSQRT) begin
        s2_side_q.exp <= -(scale_exp_q >>> 1) - MANT_SHIFT;
      end else begin
        s2_side_q.exp <= -scale_exp_q - MANT_SHIFT;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s2_seed_q <= seed;
    s2_g_q    <= rsqrt_odd ? {norm_q, 1'b0} : {1'b0, norm_q};
  end

  // SIDE BAND DELAY
  side_t side_q[3:LAST_STAGE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 3; stage <= LAST_STAGE; stage++) begin
        side_q[stage] <= '0;
      end
    end else begin
      side_q[3] <= s2_side_q;
      for (int stage = 4; stage <= LAST_STAGE; stage++) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // FIRST ITERATION
  // The multiplies are split into partial products of at most 10 x 7 or 11 x 4 bits, which are
  // added in the next stage. Whole 19 x 10 and 21 x 11 multiplies miss the cycle, and so does an
  // 11 x 6 slice, whose recoded select lines fan out too far.
  localparam int unsigned GS_SPLIT = 10;
  localparam int unsigned SG_SPLIT = 5;
  localparam int unsigned PU_SPLIT = 11;
  localparam int unsigned UP_SPLIT = 4;
  localparam int unsigned DS_SPLIT = 7;
  localparam int unsigned GS_SLICES = (G_W + GS_SPLIT - 1) / GS_SPLIT;
  localparam int unsigned SG_SLICES = (SEED_W + SG_SPLIT - 1) / SG_SPLIT;
  localparam int unsigned PU_SLICES = (P1_W + PU_SPLIT - 1) / PU_SPLIT;
  localparam int unsigned UP_SLICES = (SEED_W + 1 + UP_SPLIT - 1) / UP_SPLIT;

  logic [GS_SLICES*GS_SPLIT-1:0] g_seed_padded;
  logic [SG_SLICES*SG_SPLIT-1:0] seed_padded;
  logic [PU_SLICES*PU_SPLIT-1:0] p1_padded;
  logic [UP_SLICES*UP_SPLIT-1:0] factor_padded;
  logic [E1_W-1:0] e1;
  logic signed [E1_W-2:0] d1_full;
  logic signed [C1_W-1:0] c1_full;
  logic signed [Y1_W+1:0] c1_scaled;
  logic signed [Y1_W+1:0] y1_full;
  logic [GS_SPLIT+SG_SPLIT-1:0] s3_part_q[GS_SLICES][SG_SLICES];
  logic [SEED_W-1:0] s3_seed_q;
  logic [SEED_W:0] s3_factor_q;  // seed for 1/sqrt(x), one for 1/x
  logic [G_W-1:0] s3_g_q;
  logic [P1_W-1:0] s4_p1_q;
  logic [SEED_W-1:0] s4_seed_q;
  logic [SEED_W:0] s4_factor_q;
  logic [G_W-1:0] s4_g_q;
  logic [PU_SPLIT+UP_SPLIT-1:0] s5_part_q[PU_SLICES][UP_SLICES];
  logic [SEED_W-1:0] s5_seed_q;
  logic [G_W-1:0] s5_g_q;
  logic signed [D1_W-1:0] s6_d1_q;
  logic [SEED_W-1:0] s6_seed_q;
  logic [G_W-1:0] s6_g_q;
  logic [SEED_W+DS_SPLIT-1:0] s7_c1_low_q;
  logic signed [C1_W-DS_SPLIT-1:0] s7_c1_high_q;
  logic [SEED_W-1:0] s7_seed_q;
  logic [G_W-1:0] s7_g_q;
  logic signed [C1_W-1:0] s8_c1_q;
  logic [SEED_W-1:0] s8_seed_q;
  logic [G_W-1:0] s8_g_q;
  logic [Y1_W-1:0] s9_y1_q;
  logic [G_W-1:0] s9_g_q;

  assign g_seed_padded = (GS_SLICES * GS_SPLIT)'(s2_g_q);
  assign seed_padded   = (SG_SLICES * SG_SPLIT)'(s2_seed_q);
  assign p1_padded     = (PU_SLICES * PU_SPLIT)'(s4_p1_q);
  assign factor_padded = (UP_SLICES * UP_SPLIT)'(s4_factor_q);

  always_comb begin
    p1_full = '0;
    for (int g_slice = 0; g_slice < GS_SLICES; g_slice++) begin
      for (int s_slice = 0; s_slice < SG_SLICES; s_slice++) begin
        p1_full += (G_W + SEED_W)'(s3_part_q[g_slice][s_slice])
                   << (g_slice * GS_SPLIT + s_slice * SG_SPLIT);
      end
    end
  end

  always_comb begin
    e1 = '0;
    for (int p_slice = 0; p_slice < PU_SLICES; p_slice++) begin
      for (int f_slice = 0; f_slice < UP_SLICES; f_slice++) begin
        e1 += E1_W'(s5_part_q[p_slice][f_slice]) << (p_slice * PU_SPLIT + f_slice * UP_SPLIT);
      end
    end
  end

  assign d1_full = $signed({~e1[E1_W-2], e1[E1_W-3:0]}) >>> 10;
  assign c1_full = $signed({s7_c1_high_q, DS_SPLIT'(0)}) + $signed(C1_W'(s7_c1_low_q));
  assign c1_scaled = (side_q[8].op == RCP_RSQRT) ? (Y1_W + 2)'(s8_c1_q >>> 13)
                                                 : (Y1_W + 2)'(s8_c1_q >>> 12);
  assign y1_full = $signed({2'b00, s8_seed_q, 7'd0}) - c1_scaled;

  always_ff @(posedge clk_i) begin
    for (int g_slice = 0; g_slice < GS_SLICES; g_slice++) begin
      for (int s_slice = 0; s_slice < SG_SLICES; s_slice++) begin
        s3_part_q[g_slice][s_slice] <= g_seed_padded[g_slice*GS_SPLIT+:GS_SPLIT]
                                       * seed_padded[s_slice*SG_SPLIT+:SG_SPLIT];
      end
    end
    s3_seed_q   <= s2_seed_q;
    s3_factor_q <= (s2_side_q.op == RCP_RSQRT) ? {1'b0, s2_seed_q} : (SEED_W + 1)'(1 << SEED_W);
    s3_g_q      <= s2_g_q;

    s4_p1_q     <= p1_full[G_W+SEED_W-1:8];
    s4_seed_q   <= s3_seed_q;
    s4_factor_q <= s3_factor_q;
    s4_g_q      <= s3_g_q;

    for (int p_slice = 0; p_slice < PU_SLICES; p_slice++) begin
      for (int f_slice = 0; f_slice < UP_SLICES; f_slice++) begin
        s5_part_q[p_slice][f_slice] <= p1_padded[p_slice*PU_SPLIT+:PU_SPLIT]
                                       * factor_padded[f_slice*UP_SPLIT+:UP_SPLIT];
      end
    end
    s5_seed_q    <= s4_seed_q;
    s5_g_q       <= s4_g_q;

    s6_d1_q      <= d1_full[D1_W-1:0];
    s6_seed_q    <= s5_seed_q;
    s6_g_q       <= s5_g_q;

    s7_c1_low_q  <= s6_seed_q * s6_d1_q[DS_SPLIT-1:0];
    s7_c1_high_q <= $signed({1'b0, s6_seed_q}) * $signed(s6_d1_q[D1_W-1:DS_SPLIT]);
    s7_seed_q    <= s6_seed_q;
    s7_g_q       <= s6_g_q;

    s8_c1_q      <= c1_full;
    s8_seed_q    <= s7_seed_q;
    s8_g_q       <= s7_g_q;

    s9_y1_q      <= y1_full[Y1_W-1:0];
    s9_g_q       <= s8_g_q;
  end

  // SECOND ITERATION
  // Each multiply is split into partial products of at most 17 x 6, 10 x 6 or 7 x 9 bits, which
  // are added in the next stage. A 14 x 9 slice misses the cycle.
  localparam int unsigned GA_SPLIT = 10;
  localparam int unsigned YA_SPLIT = 6;
  localparam int unsigned PB_SPLIT = 7;
  localparam int unsigned UB_SPLIT = 9;
  localparam int unsigned DC_SPLIT = 6;
  localparam int unsigned GA_SLICES = (G_W + GA_SPLIT - 1) / GA_SPLIT;
  localparam int unsigned YA_SLICES = (Y1_W + YA_SPLIT - 1) / YA_SPLIT;
  localparam int unsigned PB_SLICES = (P2_W + PB_SPLIT - 1) / PB_SPLIT;
  localparam int unsigned UB_SLICES = (Y1_W + 1 + UB_SPLIT - 1) / UB_SPLIT;

  logic [GA_SLICES*GA_SPLIT-1:0] g_padded;
  logic [YA_SLICES*YA_SPLIT-1:0] y1_padded;
  logic [GA_SPLIT+YA_SPLIT-1:0] s10_part_q[GA_SLICES][YA_SLICES];
  logic [Y1_W-1:0] s10_y1_q;
  logic [P2_W-1:0] s11_p2_q;
  logic [Y1_W-1:0] s11_y1_q;
  logic [Y1_W:0] s11_unit_q;  // y1 for 1/sqrt(x), one for 1/x
  logic [PB_SLICES*PB_SPLIT-1:0] p2_padded;
  logic [UB_SLICES*UB_SPLIT-1:0] unit_padded;
  logic [PB_SPLIT+UB_SPLIT-1:0] s12_part_q[PB_SLICES][UB_SLICES];
  logic [Y1_W-1:0] s12_y1_q;
  logic [E2_W-1:0] e2;
  logic signed [E2_W-3:0] d2_full;
  logic signed [D2_W-1:0] s13_d2_q;
  logic [Y1_W-1:0] s13_y1_q;
  logic [Y1_W+DC_SPLIT-1:0] s14_low_q;
  logic [Y1_W+DC_SPLIT-1:0] s14_mid_q;
  logic signed [Y1_W+D2_W-2*DC_SPLIT:0] s14_high_q;
  logic [Y1_W-1:0] s14_y1_q;
  logic signed [C2_W-1:0] c2_full;
  logic signed [C2_W-1:0] s15_c2_q;
  logic [Y1_W-1:0] s15_y1_q;
  logic signed [Y2_W+1:0] c2_scaled;
  logic signed [Y2_W+1:0] y2_full;
  logic [Y2_W-1:0] s16_y2_q;

  assign g_padded    = (GA_SLICES * GA_SPLIT)'(s9_g_q);
  assign y1_padded   = (YA_SLICES * YA_SPLIT)'(s9_y1_q);
  assign p2_padded   = (PB_SLICES * PB_SPLIT)'(s11_p2_q);
  assign unit_padded = (UB_SLICES * UB_SPLIT)'(s11_unit_q);

  always_comb begin
    p2_full = '0;
    for (int g_slice = 0; g_slice < GA_SLICES; g_slice++) begin
      for (int y_slice = 0; y_slice < YA_SLICES; y_slice++) begin
        p2_full += (G_W + Y1_W)'(s10_part_q[g_slice][y_slice])
                   << (g_slice * GA_SPLIT + y_slice * YA_SPLIT);
      end
    end
  end

  always_comb begin
    e2 = '0;
    for (int p_slice = 0; p_slice < PB_SLICES; p_slice++) begin
      for (int u_slice = 0; u_slice < UB_SLICES; u_slice++) begin
        e2 += E2_W'(s12_part_q[p_slice][u_slice]) << (p_slice * PB_SPLIT + u_slice * UB_SPLIT);
      end
    end
  end

  assign d2_full = $signed({~e2[E2_W-3], e2[E2_W-4:0]}) >>> 13;
  assign c2_full = $signed(
      {s14_high_q, (2 * DC_SPLIT)'(0)}
  ) + $signed(
      C2_W'({s14_mid_q, DC_SPLIT'(0)})
  ) + $signed(
      C2_W'(s14_low_q)
  );
  assign c2_shifted = (side_q[15].op == RCP_RSQRT) ? (s15_c2_q >>> 22) : (s15_c2_q >>> 21);
  assign c2_scaled = c2_shifted[Y2_W+1:0];
  assign y2_full = $signed({3'b000, s15_y1_q, 9'd0}) - c2_scaled;

  always_ff @(posedge clk_i) begin
    for (int g_slice = 0; g_slice < GA_SLICES; g_slice++) begin
      for (int y_slice = 0; y_slice < YA_SLICES; y_slice++) begin
        s10_part_q[g_slice][y_slice] <= g_padded[g_slice*GA_SPLIT+:GA_SPLIT]
                                       * y1_padded[y_slice*YA_SPLIT+:YA_SPLIT];
      end
    end
    s10_y1_q   <= s9_y1_q;

    s11_p2_q   <= p2_full[G_W+Y1_W-1:8];
    s11_y1_q   <= s10_y1_q;
    s11_unit_q <= (side_q[10].op == RCP_RSQRT) ? {1'b0, s10_y1_q} : (Y1_W + 1)'(1 << Y1_W);

    for (int p_slice = 0; p_slice < PB_SLICES; p_slice++) begin
      for (int u_slice = 0; u_slice < UB_SLICES; u_slice++) begin
        s12_part_q[p_slice][u_slice] <= p2_padded[p_slice*PB_SPLIT+:PB_SPLIT]
                                       * unit_padded[u_slice*UB_SPLIT+:UB_SPLIT];
      end
    end
    s12_y1_q   <= s11_y1_q;

    s13_d2_q   <= d2_full[D2_W-1:0];
    s13_y1_q   <= s12_y1_q;

    s14_low_q  <= s13_y1_q * s13_d2_q[DC_SPLIT-1:0];
    s14_mid_q  <= s13_y1_q * s13_d2_q[2*DC_SPLIT-1:DC_SPLIT];
    s14_high_q <= $signed({1'b0, s13_y1_q}) * $signed(s13_d2_q[D2_W-1:2*DC_SPLIT]);
    s14_y1_q   <= s13_y1_q;

    s15_c2_q   <= c2_full;
    s15_y1_q   <= s14_y1_q;

    s16_y2_q   <= y2_full[Y2_W-1:0];
  end

  // ROUND AND RENORMALIZE
  logic        [      RECIP_W-1:0] rounded;
  logic                            round_carry;
  logic signed [        EXP_W-1:0] out_exp;
  logic                            underflow;
  logic                            out_valid_q;
  logic        [RECIP_CLIENTS-1:0] out_client_q;
  rcp_resp_t                       out_q;

  // The carry out of the rounding is decoded from y2 directly, so the exponent does not wait
  // for the incrementer.
  assign y2_rounded  = s16_y2_q + Y2_W'(1 << 7);
  assign rounded     = y2_rounded[Y2_W-2:8];
  assign round_carry = s16_y2_q[Y2_W-1] || (&s16_y2_q[Y2_W-2:7]);
  assign out_exp     = side_q[LAST_STAGE].exp + $signed(EXP_W'(round_carry));
  assign underflow   = (out_exp < EXP_MIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_client_q <= '0;
      out_q        <= '0;
    end else begin
      out_valid_q  <= side_q[LAST_STAGE].valid;
      out_client_q <= side_q[LAST_STAGE].client;
      out_q.tag    <= side_q[LAST_STAGE].tag;
      if (side_q[LAST_STAGE].err) begin
        out_q.err  <= 1'b1;
        out_q.mant <= '1;
        out_q.exp  <= RECIP_EXP_W'(EXP_MAX);
      end else if (underflow) begin
        // 1/x below the smallest exponent saturates to the smallest normalized value.
        out_q.err  <= 1'b1;
        out_q.mant <= RECIP_W'(1 << (RECIP_W - 1));
        out_q.exp  <= RECIP_EXP_W'(EXP_MIN);
      end else begin
        out_q.err  <= 1'b0;
        out_q.mant <= round_carry ? RECIP_W'(1 << (RECIP_W - 1)) : rounded;
        out_q.exp  <= RECIP_EXP_W'(out_exp);
      end
    end
  end

  assign resp_valid_o = out_valid_q ? out_client_q : '0;
  assign resp_o       = out_q;

  // ASSERTIONS
  for (genvar client = 0; client < RECIP_CLIENTS; client++) begin : g_client_checks
    `BZF_ASSERT_HANDSHAKE(a_req, req_valid_i[client], req_ready_o[client], req_i[client])
  end

  `BZF_ASSERT(a_grant_onehot, $onehot0(req_ready_o))
  `BZF_COVER(c_ready_unused, (req_ready_o != '0) && (take == '0))
  `BZF_ASSERT(a_resp_onehot, $onehot0(resp_valid_o))
  `BZF_ASSERT_KNOWN(a_resp_valid_known, resp_valid_o)
  `BZF_ASSERT(
      a_d1_in_range,
      side_q[5].valid && !side_q[5].err |-> d1_full[E1_W-2:D1_W-1] == {(E1_W - D1_W) {d1_full[D1_W-1]}})
  `BZF_ASSERT(a_y1_in_range,
              side_q[8].valid && !side_q[8].err |-> y1_full > 0 && y1_full < (19'sd1 <<< Y1_W))
  `BZF_ASSERT(
      a_d2_in_range,
      side_q[12].valid && !side_q[12].err |-> d2_full[E2_W-3:D2_W-1] == {(E2_W - D2_W - 1) {d2_full[D2_W-1]}})
  `BZF_ASSERT(
      a_y2_in_range,
      side_q[15].valid && !side_q[15].err |-> y2_full >= (29'sd1 <<< (Y2_W - 2)) && y2_full <= (29'sd1 <<< (Y2_W - 1)))
  `BZF_ASSERT(
      a_round_carry,
      side_q[LAST_STAGE].valid && !side_q[LAST_STAGE].err |-> round_carry == y2_rounded[Y2_W-1])

endmodule
