# Timing constraints of csw_coherent, in picoseconds (ASAP7 library units)

set clock_port clk_i
set reset_port rst_ni
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Port clock
# Whatever drives or reads a port (the die-to-die adapter, the APB master, or
# in a unit laid out alone the next unit of the switch) has its registers
# behind a clock tree like ours. The ports are timed against a virtual clock
# whose source latency stands for that tree, so an input is not seen to change
# at the ideal clock edge, ahead of our own registers. Before the tree is
# built, clk carries the same latency as an ideal estimate. 80 ps is about
# the insertion delay of the smallest units' trees (79 to 85 ps). A larger
# unit's tree is deeper (200 ps in the snoop multicast engine), and its
# inputs get hold buffers for the difference.
set tree_latency 80
create_clock -name clk_port -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_port]
set_clock_latency $tree_latency [get_clocks clk]

# Ports
# The die-to-die adapter and the APB master launch and capture on the same
# clock, so a fifth of the period is left to each of them. The minimum delay
# is the clock-to-output time and wire of the driving register.
set io_max [expr {0.2 * $clock_period}]
set io_min 50
set_input_delay -clock clk_port -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk_port -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk_port -max $io_max [all_outputs]
set_output_delay -clock clk_port -min $io_min [all_outputs]

# Reset
# At the top of a build rst_ni goes to the reset synchronizer alone, which
# takes it asynchronously, so there the input has no timed path. A unit laid
# out alone gets its rst_ni from the last synchronizer stage, a register of
# the port clock, so the release is timed as an input like the others and
# checked for recovery and removal at every clear pin.
set build_tops {csw_top csw_coherent csw_pooling}
set design [current_design]
if {![regexp {^\w+$} $design]} {
  # Some tools return a design object rather than its name
  set design [get_name $design]
}
if {$design in $build_tops} {
  set_false_path -from [get_ports $reset_port]
}
