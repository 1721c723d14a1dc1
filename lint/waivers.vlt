`verilator_config
// Lint waivers and settings, one rule a line, each with its reason

// Reset checks in assertions sample the synchronized reset as data on the
// clock edge, and so do link_ready_o and pready_o, whose registers follow it
// to go low at the first edge of a reset. The rest of the logic uses it only
// as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q'"

// Without the DFG pass (-fno-dfg in the Makefile) Verilator reports the same
// synchronized reset under the names of the ports that carry it, the top
// level's rst_n and the reset input of the fabric's middle elements.
lint_off -rule SYNCASYNCNET -file "*rtl/top/csw_top.sv" -match "*top.rst_n'"
lint_off -rule SYNCASYNCNET -file "*rtl/core/csw_fab_elem.sv" -match "*.u_fab.g_middle*.u_elem.rst_ni'"

// The package holds the limits and the register map of every unit, and some
// of them belong to units that are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/csw_pkg.sv"

// The class of an opcode is its top two bits, so the rest are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/csw_pkg.sv" -match "*'op'*"

// A bit flip from the testbench carries the widest address and word of any
// RAM model, and each model reads only its own width.
lint_off -rule UNUSEDSIGNAL -file "*rtl/prim/models/fakeram7_*.sv" -match "*'flip_*"

// The arbiter's prefix levels are one array, so Verilator sees each level
// feeding the next as a combinational loop through one variable (UNOPTFLAT).
// Split per level, the array has no loop. With the DFG pass on, untangling
// these loops took a fifth of the pooling pass.
split_var -module "csw_prio_arb" -var "prefix"
