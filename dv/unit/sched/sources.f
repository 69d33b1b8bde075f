${BZF_ROOT}/rtl/common/bzf_rr_arb.sv
${BZF_ROOT}/rtl/sched/bzf_sched_admit.sv
${BZF_ROOT}/rtl/sched/bzf_sched_jobs.sv
${BZF_ROOT}/rtl/sched/bzf_sched_select.sv
${BZF_ROOT}/rtl/sched/bzf_sched_fill.sv
${BZF_ROOT}/rtl/sched/bzf_sched_issue.sv
${BZF_ROOT}/rtl/sched/bzf_sched_rec.sv
${BZF_ROOT}/rtl/sched/bzf_sched_return.sv
${BZF_ROOT}/rtl/sched/bzf_sched_ctx.sv
${BZF_ROOT}/rtl/sched/bzf_sched.sv
