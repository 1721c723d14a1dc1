# Fabric element input: a message is offered until granted once, leaves
# whole and header first with its grant's class, VC and output, and within
# its (class, output) queue in arrival order with its data
# depth4: 4-flit buffer, 128-bit flits, bounded (BMC, 8 cycles from reset)
[tasks]
depth4

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_ram_1r1w.sv rtl/csw_fab_in.sv csw_fab_in_props.sv csw_fab_in_formal.sv --top csw_fab_in_formal -G DEPTH=4
prep -top csw_fab_in_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_fab_in.sv rtl/core/csw_fab_in.sv
csw_fab_in_props.sv dv/formal/csw_fab_in_props.sv
csw_fab_in_formal.sv dv/formal/csw_fab_in_formal.sv
