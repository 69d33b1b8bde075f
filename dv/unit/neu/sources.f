${BZF_ROOT}/rtl/neu/bzf_neu.sv
