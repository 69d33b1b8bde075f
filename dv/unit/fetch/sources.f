${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/common/bzf_rr_arb.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch_pkg.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch_issue.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch.sv
