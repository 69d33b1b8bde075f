${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/common/bzf_rr_arb.sv
${BZF_ROOT}/rtl/fetch/bzf_fetch.sv
