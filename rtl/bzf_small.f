+incdir+${BZF_ROOT}/rtl/include
${BZF_ROOT}/rtl/pkg/bzf_cfg_small_pkg.sv
-f ${BZF_ROOT}/rtl/bzf_units.f
