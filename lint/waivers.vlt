`verilator_config
// Lint waivers, one rule a line, each with its reason

// Reset checks in assertions sample the synchronized reset as data on the
// clock edge, and so do link_ready_o and pready_o, whose registers follow it
// to go low at the first edge of a reset. The rest of the logic uses it only
// as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.sync_q'"

// The package holds the limits and the register map of every unit, and some
// of them belong to units that are not built yet.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/csw_pkg.sv"

// The class of an opcode is its top two bits, so the rest are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/csw_pkg.sv" -match "*'op'*"

// A bit flip from the testbench carries the widest address and word of any
// RAM model, and each model reads only its own width.
lint_off -rule UNUSEDSIGNAL -file "*rtl/prim/models/fakeram7_*.sv" -match "*'flip_*"
