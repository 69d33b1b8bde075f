# Hold repair on the global routes with the buffer limit at 100 percent, for a
# block whose SRAM pins need more hold buffers than that limit allows. The
# changed nets are routed again incrementally before detailed routing.
estimate_parasitics -global_routing
global_route -start_incremental
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
global_route -end_incremental
