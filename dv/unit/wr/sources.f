${BZF_ROOT}/rtl/common/bzf_ram_macro.sv
${BZF_ROOT}/rtl/common/bzf_ram_1p.sv
-f ${BZF_ROOT}/rtl/common/sim/bzf_sim_models.f
${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/wr/bzf_wr_buf.sv
${BZF_ROOT}/rtl/wr/bzf_wr_commit.sv
${BZF_ROOT}/rtl/wr/bzf_wr_issue.sv
${BZF_ROOT}/rtl/wr/bzf_wr_wchan.sv
${BZF_ROOT}/rtl/wr/bzf_wr_track.sv
${BZF_ROOT}/rtl/wr/bzf_wr.sv
