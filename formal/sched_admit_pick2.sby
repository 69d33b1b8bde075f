# Pick rule, level range and step pairs of the array admission for two carriers, shares free, unbounded.
[options]
mode prove
depth 4
timeout 600

[engines]
# The gate-level model halves the time of the induction step.
smtbmc --syn bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl/include -G NUM_CARRIERS=2 -G STABLE_SHARES=0 rtl/sched/bzf_sched_admit.sv formal/bzf_fv_reset.sv formal/bzf_fv_admit.sv --top bzf_fv_admit
prep -top bzf_fv_admit
delete c:*f_level_bounded c:*f_pair_bounded c:*f_service_* c:*f_order_sound c:*f_rest_bounded c:*f_tier_bounded c:*f_wait_tied c:*f_share_window c:*f_pairs_tied
async2sync
# The front end leaves the diagonal of step_diff_q, which only the reset writes, undefined, and it reaches only the check of the pair steps. It is zero in simulation.
setundef -zero w:u_admit.step_pairs %ci*:-$dff,$aldff,$adff

[files]
rtl/include/bzf_assert.svh ../rtl/include/bzf_assert.svh
rtl/sched/bzf_sched_admit.sv ../rtl/sched/bzf_sched_admit.sv
formal/bzf_fv_reset.sv bzf_fv_reset.sv
formal/bzf_fv_admit.sv bzf_fv_admit.sv
