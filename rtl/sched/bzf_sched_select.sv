// First candidate by key, as a tree: the oldest wrapped age, or the lowest plain key.
module bzf_sched_select #(
  parameter int unsigned N = 16,
  parameter int unsigned KEY_W = 8,
  parameter bit WRAPPED = 1'b1,  // keys are ages that wrap, compared by their difference
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic [    N-1:0]            cand_i,
  input  logic [    N-1:0][KEY_W-1:0] key_i,
  output logic                        valid_o,
  output logic [IDX_W-1:0]            idx_o
);

  localparam int unsigned LEAVES = 1 << IDX_W;

  logic [LEAVES-1:0]            valid;
  logic [LEAVES-1:0][KEY_W-1:0] best_key;
  logic [LEAVES-1:0][IDX_W-1:0] best_idx;

  always_comb begin
    valid    = '0;
    best_key = '0;
    for (int unsigned n = 0; n < LEAVES; n++) begin
      best_idx[n] = IDX_W'(n);
    end
    valid[N-1:0]    = cand_i;
    best_key[N-1:0] = key_i;

    for (int unsigned level = 0; level < IDX_W; level++) begin
      for (int unsigned n = 0; n < LEAVES; n += (2 << level)) begin
        automatic int unsigned m = n + (1 << level);
        automatic logic later_wins;
        automatic logic signed [KEY_W-1:0] age_diff = best_key[m] - best_key[n];
        if (WRAPPED) begin
          later_wins = age_diff < 0;
        end else begin
          later_wins = best_key[m] < best_key[n];
        end
        if (valid[m] && (!valid[n] || later_wins)) begin
          best_key[n] = best_key[m];
          best_idx[n] = best_idx[m];
        end
        valid[n] = valid[n] || valid[m];
      end
    end

    valid_o = valid[0];
    idx_o   = best_idx[0];
  end

endmodule
