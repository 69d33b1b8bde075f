${BZF_ROOT}/rtl/sched/bzf_sched_admit.sv
${BZF_ROOT}/formal/bzf_fv_admit.sv
