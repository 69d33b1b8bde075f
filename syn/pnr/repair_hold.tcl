# Ports and short flop-to-flop paths need many hold buffers at BC, more than
# the stock limit lets the clock tree step insert (the scratchpad's SRAM data
# pins need more buffers than it has cells), so hold is repaired again here
# with the buffer limit at 100 percent. A part whose input buffers outnumber
# its cells stops at that limit, so the repair runs up to HOLD_REPAIR_PASSES
# times, each with the limit taken over the cells of the pass before. The new
# buffers are legalized before routing.
for {set pass 1} {$pass <= $::env(HOLD_REPAIR_PASSES)} {incr pass} {
  if {![catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
                 -max_buffer_percent 100 -verbose} message]} {
    break
  }
  if {$pass == $::env(HOLD_REPAIR_PASSES)} {
    error $message
  }
  puts "hold repair pass $pass stopped: $message"
}
detailed_placement
check_placement -verbose
