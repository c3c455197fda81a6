# Timing repair at clock-tree synthesis, in place of the flow's own (SKIP_CTS_REPAIR_TIMING = 1, POST_CTS_TCL):
# the same repair and detailed placement, with a hold-buffer budget of 60% of the cells instead of 20%. Why: an
# input port may change at the clock edge itself (set_input_delay -min 0), so each synchronous input, the reset
# among them, needs about 120 ps of delay at the fast corner to hold behind the block's clock tree; in a block of
# a few thousand cells that takes more buffers than the default budget allows (romread: 1,824 for 7,000 cells).
repair_timing_helper -max_buffer_percent 60
detailed_placement
check_placement -verbose
