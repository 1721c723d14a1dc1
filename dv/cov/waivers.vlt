`verilator_config
// Coverage exclusions, each with its reason

// The testbench and the cover points themselves are not design
coverage_off -file "dv/*"

// Simulation models of the ASAP7 SRAM macros, which synthesis takes from the
// macro libraries
coverage_off -file "rtl/prim/models/*"

// Build wrappers that only fix the parameters of csw_top, which the testbench
// instantiates directly with the same values
coverage_off -file "rtl/top/csw_coherent.sv"
coverage_off -file "rtl/top/csw_pooling.sv"
