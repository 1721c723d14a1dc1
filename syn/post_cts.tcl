# Hold repair after the clock tree, with room for a buffer on every input bit

# The flow's own pass stops at a fixed share of buffers. The port clock of
# syn/csw.sdc has a latency below the insertion delay of every unit's tree,
# and a large unit's tree is up to twice as deep, so its wide inputs still
# need a buffer on many bits.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement -verbose
