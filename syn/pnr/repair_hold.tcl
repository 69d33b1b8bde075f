# Ports and short flop-to-flop paths need many hold buffers at BC, more than
# the stock limit lets the clock tree step insert (the scratchpad's SRAM data
# pins need more buffers than it has cells), so hold is repaired again here
# with the buffer limit at HOLD_BUFFER_PERCENT. The new buffers are legalized before routing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
