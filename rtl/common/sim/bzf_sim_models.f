${BZF_ROOT}/rtl/common/sim/bzf_fakeram_model.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_256x256.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_64x256.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_128x64.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_256x32.sv
${BZF_ROOT}/rtl/common/sim/fakeram7_2048x39.sv
