${BZF_ROOT}/rtl/common/bzf_fifo.sv
${BZF_ROOT}/rtl/gram/bzf_gram.sv
${BZF_ROOT}/rtl/dom/bzf_dom.sv
