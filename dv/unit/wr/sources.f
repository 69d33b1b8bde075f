${BZF_ROOT}/rtl/common/bzf_ram_1p.sv
${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/wr/bzf_wr_buf.sv
${BZF_ROOT}/rtl/wr/bzf_wr_commit.sv
${BZF_ROOT}/rtl/wr/bzf_wr.sv
