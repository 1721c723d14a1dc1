# Coherence tracker timeout: an entry closes within TRK_TIMEOUT + 2 ticks of
# opening, with the tracker checks of csw_trk.sby. Over the CPU budget of
# make formal, so it is not in FORMAL_PROOFS.
# tmo4: 4 entries (1 kept), TRK_TIMEOUT of 1 tick, bounded (BMC, 56 cycles from reset)
[tasks]
tmo4

[options]
mode bmc
depth 56

[engines]
abc bmc3

[script]
tmo4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_fifo.sv rtl/csw_ram_1r1w.sv rtl/csw_trk.sv csw_trk_props.sv csw_trk_formal.sv --top csw_trk_formal -G ENTRIES=4 -G KEPT=1 -G TIMEOUT=1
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
