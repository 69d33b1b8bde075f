# The layout times the same clock and port budgets as synthesis.
source $::env(BZF_ROOT)/syn/bzf_top.sdc
