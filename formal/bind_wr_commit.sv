// Reset assumption for the commit proof.
bind bzf_wr_commit bzf_fv_reset u_fv_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
