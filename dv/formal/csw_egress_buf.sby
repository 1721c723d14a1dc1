# Egress per-VC queues: every flit pushed on a VC leaves it once, in order,
# with its data, source and length
# slots2: 2 slots, 2 VCs and 1-bit flits, unbounded (PDR)
# slots3: 3 slots, 2 VCs and 1-bit flits, unbounded (PDR)
[tasks]
slots2
slots3

[options]
mode prove

[engines]
abc pdr

[script]
slots2: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_ram_1r1w.sv rtl/csw_egress_buf.sv csw_egress_buf_props.sv csw_egress_buf_formal.sv --top csw_egress_buf_formal -G SLOTS=2 -G FLIT_W=1
slots3: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_ram_1r1w.sv rtl/csw_egress_buf.sv csw_egress_buf_props.sv csw_egress_buf_formal.sv --top csw_egress_buf_formal -G SLOTS=3 -G FLIT_W=1
prep -top csw_egress_buf_formal
memory_map
opt -fast

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_egress_buf.sv rtl/core/csw_egress_buf.sv
csw_egress_buf_props.sv dv/formal/csw_egress_buf_props.sv
csw_egress_buf_formal.sv dv/formal/csw_egress_buf_formal.sv
