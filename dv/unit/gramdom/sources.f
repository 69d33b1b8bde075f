${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/gram/bzf_gram_pkg.sv
${BZF_ROOT}/rtl/gram/bzf_gram_sigma.sv
${BZF_ROOT}/rtl/gram/bzf_gram_issue.sv
${BZF_ROOT}/rtl/gram/bzf_gram_scale.sv
${BZF_ROOT}/rtl/gram/bzf_gram_norm.sv
${BZF_ROOT}/rtl/gram/bzf_gram.sv
${BZF_ROOT}/rtl/dom/bzf_dom_pkg.sv
${BZF_ROOT}/rtl/dom/bzf_dom_eval.sv
${BZF_ROOT}/rtl/dom/bzf_dom.sv
