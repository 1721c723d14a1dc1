# Fabric element input: a message is offered until granted once, leaves
# whole and header first with its grant's class, VC and output, and within
# its (class, output) queue in arrival order with its data
# depth4: 4-flit buffer, 128-bit flits, 8 outputs, bounded (BMC, 8 cycles from reset)
# out2: as depth4 with 2 outputs (8 queues), bounded (BMC, 10 cycles from reset)
[tasks]
depth4
out2

[options]
mode bmc
depth4: depth 8
out2: depth 10

[engines]
abc bmc3

[script]
depth4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_ram_1r1w.sv rtl/csw_fab_in.sv csw_fab_in_props.sv csw_fab_in_formal.sv --top csw_fab_in_formal -G DEPTH=4
out2: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_ram_1r1w.sv rtl/csw_fab_in.sv csw_fab_in_props.sv csw_fab_in_formal.sv --top csw_fab_in_formal -G DEPTH=4 -G NUM_OUT=2
prep -top csw_fab_in_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_fab_in.sv rtl/core/csw_fab_in.sv
csw_fab_in_props.sv dv/formal/csw_fab_in_props.sv
csw_fab_in_formal.sv dv/formal/csw_fab_in_formal.sv
