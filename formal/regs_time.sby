[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl/include rtl/pkg/bzf_cfg_small_pkg.sv rtl/pkg/bzf_pkg.sv rtl/regs/bzf_regs_car.sv rtl/regs/bzf_regs.sv formal/bzf_fv_reset.sv formal/bind_regs.sv --top bzf_regs
hierarchy -top bzf_regs
prep -top bzf_regs
async2sync

[files]
rtl/include/bzf_assert.svh ../rtl/include/bzf_assert.svh
rtl/pkg/bzf_cfg_small_pkg.sv ../rtl/pkg/bzf_cfg_small_pkg.sv
rtl/pkg/bzf_pkg.sv ../rtl/pkg/bzf_pkg.sv
rtl/regs/bzf_regs_car.sv ../rtl/regs/bzf_regs_car.sv
rtl/regs/bzf_regs.sv ../rtl/regs/bzf_regs.sv
formal/bzf_fv_reset.sv bzf_fv_reset.sv
formal/bind_regs.sv bind_regs.sv
