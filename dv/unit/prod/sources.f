${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/prod/bzf_prod_pkg.sv
${BZF_ROOT}/rtl/prod/bzf_prod_mul.sv
${BZF_ROOT}/rtl/prod/bzf_prod_feed.sv
${BZF_ROOT}/rtl/prod/bzf_prod_col.sv
${BZF_ROOT}/rtl/prod/bzf_prod_pow.sv
${BZF_ROOT}/rtl/prod/bzf_prod_scale.sv
${BZF_ROOT}/rtl/prod/bzf_prod.sv
