${BZF_ROOT}/rtl/common/bzf_rr_arb.sv
${BZF_ROOT}/rtl/common/bzf_rr_gnt.sv
${BZF_ROOT}/rtl/recip/bzf_recip_table.sv
${BZF_ROOT}/rtl/recip/bzf_recip.sv
