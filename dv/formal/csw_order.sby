# Ordering tracker of one rx port: counts are exact and never wrap, a live
# entry keeps its key and egress port, a pinned one its middle path, and live
# keys stay apart
# limit509: 2 egress ports, up to 509 messages of an entry in flight, unbounded (k-induction)
[tasks]
limit509

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_order.sv csw_order_props.sv csw_order_formal.sv --top csw_order_formal -G LIMIT=509
prep -top csw_order_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_order.sv rtl/core/csw_order.sv
csw_order_props.sv dv/formal/csw_order_props.sv
csw_order_formal.sv dv/formal/csw_order_formal.sv
