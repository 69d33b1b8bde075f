# Share over a window of 32 admissions, two carriers with fixed shares, unbounded.
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl/include -G NUM_CARRIERS=2 -G STABLE_SHARES=1 rtl/pkg/bzf_cfg_small_pkg.sv rtl/pkg/bzf_pkg.sv rtl/sched/bzf_sched_admit.sv formal/bzf_fv_reset.sv formal/bzf_fv_admit.sv --top bzf_fv_admit
prep -top bzf_fv_admit
delete c:*f_pick_* c:*f_share_first c:*f_charge_backlogged c:*f_idle_deficit_clear c:*f_deficit_bounded c:*f_service_wait c:*f_step_fits
async2sync

[files]
rtl/include/bzf_assert.svh ../rtl/include/bzf_assert.svh
rtl/pkg/bzf_cfg_small_pkg.sv ../rtl/pkg/bzf_cfg_small_pkg.sv
rtl/pkg/bzf_pkg.sv ../rtl/pkg/bzf_pkg.sv
rtl/sched/bzf_sched_admit.sv ../rtl/sched/bzf_sched_admit.sv
formal/bzf_fv_reset.sv bzf_fv_reset.sv
formal/bzf_fv_admit.sv bzf_fv_admit.sv
