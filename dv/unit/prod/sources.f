${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/prod/bzf_prod_col.sv
${BZF_ROOT}/rtl/prod/bzf_prod.sv
