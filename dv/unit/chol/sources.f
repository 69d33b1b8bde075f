${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/chol/bzf_chol_pkg.sv
${BZF_ROOT}/rtl/chol/bzf_chol_csa.sv
${BZF_ROOT}/rtl/chol/bzf_chol_mul_cs.sv
${BZF_ROOT}/rtl/chol/bzf_chol_mul.sv
${BZF_ROOT}/rtl/chol/bzf_chol_mac.sv
${BZF_ROOT}/rtl/chol/bzf_chol_store.sv
${BZF_ROOT}/rtl/chol/bzf_chol_wb.sv
${BZF_ROOT}/rtl/chol/bzf_chol_scale.sv
${BZF_ROOT}/rtl/chol/bzf_chol_pivot.sv
${BZF_ROOT}/rtl/chol/bzf_chol_recips.sv
${BZF_ROOT}/rtl/chol/bzf_chol_out.sv
${BZF_ROOT}/rtl/chol/bzf_chol_slot.sv
${BZF_ROOT}/rtl/chol/bzf_chol_arb.sv
${BZF_ROOT}/rtl/chol/bzf_chol.sv
