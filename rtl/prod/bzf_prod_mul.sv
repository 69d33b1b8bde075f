// Multiply in four stages (five with ROW_STAGE): six slice products of b, three pair sums and two adds.
module bzf_prod_mul #(
  parameter  int unsigned A_W       = 18,
  parameter  int unsigned B_W       = 18,        // unsigned
  parameter  bit          A_SIGNED  = 1'b0,
  parameter  bit          ROW_STAGE = 1'b0,      // register the rows of each slice product
  localparam int unsigned P_W       = A_W + B_W
) (
  input  logic           clk_i,
  input  logic           en_i,   // every stage holds while low
  input  logic [A_W-1:0] a_i,
  input  logic [B_W-1:0] b_i,
  output logic [P_W-1:0] prod_o  // a_i * b_i, four enabled cycles after, five with ROW_STAGE
);

  localparam int unsigned SLICES = 6;
  localparam int unsigned SLICE_W = (B_W + SLICES - 1) / SLICES;
  localparam int unsigned PART_W = A_W + SLICE_W + 2;
  localparam int unsigned PAIR_W = PART_W + SLICE_W;
  localparam int unsigned LOW_W = PAIR_W + 2 * SLICE_W;

  logic signed [             A_W:0] a_ext;
  logic        [SLICE_W*SLICES-1:0] b_ext;
  logic signed [        PART_W-1:0] part_q [SLICES];
  logic signed [        PAIR_W-1:0] pair_q [     3];
  logic signed [         LOW_W-1:0] low_q;
  logic signed [        PAIR_W-1:0] high_q;
  logic signed [           P_W-1:0] prod_q;

  assign a_ext = A_SIGNED ? $signed({a_i[A_W-1], a_i}) : $signed({1'b0, a_i});
  assign b_ext = (SLICE_W * SLICES)'(b_i);

  // SLICE PRODUCTS
  // With ROW_STAGE the selected rows of a slice are registered before their sum, which
  // keeps the fan-out of the b bits out of the add.
  if (ROW_STAGE) begin : g_rows
    logic signed [PART_W-1:0] row_q[SLICES][SLICE_W];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          for (int unsigned bit_index = 0; bit_index < SLICE_W; bit_index++) begin
            row_q[slice][bit_index] <= b_ext[slice*SLICE_W+bit_index] ?
                PART_W'(a_ext) <<< bit_index : '0;
          end
        end
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          automatic logic signed [PART_W-1:0] sum = '0;
          for (int unsigned bit_index = 0; bit_index < SLICE_W; bit_index++) begin
            sum += row_q[slice][bit_index];
          end
          part_q[slice] <= sum;
        end
      end
    end
  end else begin : g_direct
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          part_q[slice] <= PART_W'(a_ext * $signed({1'b0, b_ext[slice*SLICE_W+:SLICE_W]}));
        end
      end
    end
  end

  // SUMS
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned pair = 0; pair < 3; pair++) begin
        pair_q[pair] <= PAIR_W'(part_q[2*pair]) + (PAIR_W'(part_q[2*pair+1]) <<< SLICE_W);
      end

      low_q  <= LOW_W'(pair_q[0]) + (LOW_W'(pair_q[1]) <<< (2 * SLICE_W));
      high_q <= pair_q[2];

      prod_q <= P_W'(low_q) + (P_W'(high_q) <<< (4 * SLICE_W));
    end
  end

  assign prod_o = prod_q;

endmodule
