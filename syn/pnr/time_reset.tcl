# Synthesis and placement leave the reset release untimed because the net
# reaches every flop unbuffered. Placement repair has buffered it by now, so
# the exception is lifted here and the clock tree step, global route and the
# final report all time the release at both corners.
unset_path_exceptions -from [get_ports rst_ni]
report_checks -from [get_ports rst_ni] -path_delay max -format end -group_path_count 1
