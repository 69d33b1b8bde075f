[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl/include rtl/pkg/bzf_cfg_small_pkg.sv rtl/pkg/bzf_pkg.sv rtl/wr/bzf_wr_commit.sv formal/bzf_fv_reset.sv formal/bind_wr_commit.sv --top bzf_wr_commit
hierarchy -top bzf_wr_commit
prep -top bzf_wr_commit
async2sync

[files]
rtl/include/bzf_assert.svh ../rtl/include/bzf_assert.svh
rtl/pkg/bzf_cfg_small_pkg.sv ../rtl/pkg/bzf_cfg_small_pkg.sv
rtl/pkg/bzf_pkg.sv ../rtl/pkg/bzf_pkg.sv
rtl/wr/bzf_wr_commit.sv ../rtl/wr/bzf_wr_commit.sv
formal/bzf_fv_reset.sv bzf_fv_reset.sv
formal/bind_wr_commit.sv bind_wr_commit.sv
