`verilator_config
// Coverage exclusions, each with its reason. Line numbers are those of the
// source, and a line that moves must be moved here too.

// The testbench and the cover points themselves are not design
coverage_off -file "dv/*"

// Simulation models of the ASAP7 SRAM macros, which synthesis takes from the
// macro libraries
coverage_off -file "rtl/prim/models/*"

// Build wrappers that only fix the parameters of csw_top, which the testbench
// instantiates directly with the same values
coverage_off -file "rtl/top/csw_coherent.sv"
coverage_off -file "rtl/top/csw_pooling.sv"

// Macro choice: a constant function that sets a localparam, so it runs when
// the design elaborates and never in simulation
coverage_off -file "rtl/prim/csw_ram_1p.sv" -lines 40-57
coverage_off -file "rtl/prim/csw_ram_1r1w.sv" -lines 41-58

// Deferred immediate assertions of the arbiter, left out of synthesis. Their
// guard against X requests is never false in two-state Verilator.
coverage_off -file "rtl/prim/csw_prio_arb.sv" -lines 57-72

// Case arms that return from a function. Verilator 5.052 counts no such arm,
// even when the function runs (seen in a small example too). Snoops and the
// other kinds reach both groups in every coherent test, and err_malformed
// sends opcodes outside the table.
coverage_off -file "rtl/core/csw_coh_net.sv" -lines 70-71
coverage_off -file "rtl/core/csw_ingress_decode.sv" -lines 42-44

// Packages: Verilator places no coverage points in a package, so their
// functions are measured through the lines that call them
coverage_off -file "rtl/pkg/csw_pkg.sv"
coverage_off -file "rtl/core/csw_sf_secded_pkg.sv"
