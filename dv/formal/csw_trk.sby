# Coherence tracker: at most one REQ or way-holding BI entry per line, the
# search reports it, an open or update that blocks finds its line clear, and
# an entry closes within TRK_TIMEOUT + 2 ticks of opening
# own4: 4 entries (1 kept), timers off, unbounded (k-induction)
# tmo2: 2 entries (1 kept), TRK_TIMEOUT of 1 tick, bounded (BMC, 56 cycles from reset)
[tasks]
own4
tmo2

[options]
own4: mode prove
own4: depth 2
tmo2: mode bmc
tmo2: depth 56

[engines]
own4: smtbmc yices
tmo2: abc bmc3

[script]
own4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_fifo.sv rtl/csw_ram_1r1w.sv rtl/csw_trk.sv csw_trk_props.sv csw_trk_formal.sv --top csw_trk_formal -G ENTRIES=4 -G KEPT=1 -G TIMEOUT=0
tmo2: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_fifo.sv rtl/csw_ram_1r1w.sv rtl/csw_trk.sv csw_trk_props.sv csw_trk_formal.sv --top csw_trk_formal -G ENTRIES=2 -G KEPT=1 -G TIMEOUT=1 -G TIME_W=12
prep -top csw_trk_formal
memory_map
opt -fast

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_fifo.sv rtl/prim/csw_fifo.sv
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_trk.sv rtl/core/csw_trk.sv
csw_trk_props.sv dv/formal/csw_trk_props.sv
csw_trk_formal.sv dv/formal/csw_trk_formal.sv
