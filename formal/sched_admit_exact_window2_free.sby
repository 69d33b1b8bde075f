# Share window of the exact-path budget for two carriers, bounded to 190 cycles (one window of 32 admissions six cycles apart) from any state that the invariants of sched_admit_exact_bound2 allow.
[options]
mode bmc
depth 190
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D BZF_FV_FREE_START -I rtl/include -G NUM_CARRIERS=2 -G STABLE_SHARES=1 -G EXACT=1 rtl/sched/bzf_sched_admit.sv formal/bzf_fv_admit.sv --top bzf_fv_admit
prep -top bzf_fv_admit
delete c:*f_pick_* c:*f_share_first c:*f_charge_backlogged c:*f_age_order c:*f_service_wait c:*f_order_sound c:*f_rest_bounded c:*f_tier_bounded c:*f_wait_tied c:*f_phase_alternates c:*f_pairs_tied
chformal -assert2assume c:*f_entries_sound c:*f_stages_sound c:*f_returns_tied c:*f_terms_held c:*f_steps_tied c:*f_window_counted c:*f_level_rest c:*f_level_floor c:*f_step_pairs c:*f_pair_bounded c:*f_level_bounded c:*f_level_pairs c:*f_clears_epoched c:*f_select_single c:*f_drop_copied c:*f_clear_rule c:*f_charge_not_joining c:*f_sums_tied
async2sync
# The front end leaves the diagonal of step_diff_q, which only the reset writes, undefined, and it reaches only the check of the pair steps. It is zero in simulation.
setundef -zero w:u_admit.step_pairs %ci*:-$dff,$aldff,$adff

[files]
rtl/include/bzf_assert.svh ../rtl/include/bzf_assert.svh
rtl/sched/bzf_sched_admit.sv ../rtl/sched/bzf_sched_admit.sv
formal/bzf_fv_admit.sv bzf_fv_admit.sv
