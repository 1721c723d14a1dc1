# Timing constraints of csw_coherent, in picoseconds (ASAP7 library units)

set clock_port clk_i
set reset_port rst_ni
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Link and APB ports
# The die-to-die adapter and the APB master launch and capture on the same
# clock, so a fifth of the period is left to each of them.
set io_max [expr {0.2 * $clock_period}]
set io_min 50
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports $reset_port]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Reset
# The reset is asserted asynchronously and released through the reset
# synchronizer inside the block, so the input itself has no timed path.
set_false_path -from [get_ports $reset_port]
