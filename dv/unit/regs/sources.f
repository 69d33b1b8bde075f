${BZF_ROOT}/rtl/regs/bzf_regs_car.sv
${BZF_ROOT}/rtl/regs/bzf_regs.sv
