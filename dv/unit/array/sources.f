${BZF_ROOT}/rtl/array/bzf_array_pkg.sv
${BZF_ROOT}/rtl/array/bzf_array_acc.sv
${BZF_ROOT}/rtl/array/bzf_array_csa.sv
${BZF_ROOT}/rtl/array/bzf_array_lane.sv
${BZF_ROOT}/rtl/array/bzf_array_tree.sv
${BZF_ROOT}/rtl/array/bzf_array_arb.sv
${BZF_ROOT}/rtl/array/bzf_array.sv
