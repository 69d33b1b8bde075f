# Ports and short flop-to-flop paths need many hold buffers at BC, more than
# the stock limit lets the clock tree step insert, so hold is repaired again
# here with a wider limit. The new buffers are legalized before routing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
