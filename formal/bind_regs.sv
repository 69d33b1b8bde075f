// Reset assumption for the TIME proof.
bind bzf_regs bzf_fv_reset u_fv_reset (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
