${BZF_ROOT}/rtl/array/bzf_array_pkg.sv
${BZF_ROOT}/rtl/array/bzf_array_csa.sv
${BZF_ROOT}/rtl/neu/bzf_neu_pkg.sv
${BZF_ROOT}/rtl/neu/bzf_neu_mul.sv
${BZF_ROOT}/rtl/neu/bzf_neu_vform.sv
${BZF_ROOT}/rtl/neu/bzf_neu_limit.sv
${BZF_ROOT}/rtl/neu/bzf_neu_exp.sv
${BZF_ROOT}/rtl/neu/bzf_neu_sweep.sv
${BZF_ROOT}/rtl/neu/bzf_neu.sv
