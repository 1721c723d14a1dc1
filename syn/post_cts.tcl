# Hold repair after the clock tree, with room for a buffer on every input bit

# The flow's own pass stops at a fixed share of buffers. A unit laid out alone
# has its inputs timed from the clock source while its registers and RAM
# macros sit behind the tree, so each wide input port needs hold buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose
