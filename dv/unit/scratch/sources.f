${BZF_ROOT}/rtl/common/bzf_rr_arb.sv
${BZF_ROOT}/rtl/common/bzf_rr_gnt.sv
${BZF_ROOT}/rtl/common/bzf_ram_macro.sv
${BZF_ROOT}/rtl/common/bzf_ram_1p.sv
${BZF_ROOT}/rtl/common/sim/bzf_fakeram_model.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_256x256.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_64x256.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_128x64.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_256x32.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_2048x39.sv
${BZF_ROOT}/rtl/scratch/bzf_scratch.sv
