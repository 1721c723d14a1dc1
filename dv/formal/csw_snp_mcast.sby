# Snoop multicast: every target of a load is picked once unless the entry is
# cancelled, its copy leaves on its own port, a cancel marks every queued
# copy of the entry, and an agent whose port has room is picked within
# NUM_AGENTS cycles whatever the other ports hold
# ent4: 4 entries, 2 agents and 2 ports, unbounded (PDR)
# ent8: 8 entries, 3 agents and 3 ports, unbounded (PDR)
[tasks]
ent4
ent8

[options]
mode prove

[engines]
abc pdr

[script]
ent4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ram_1r1w.sv rtl/csw_snp_mcast.sv csw_snp_mcast_props.sv csw_snp_mcast_formal.sv --top csw_snp_mcast_formal -G ENTRIES=4
ent8: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ram_1r1w.sv rtl/csw_snp_mcast.sv csw_snp_mcast_props.sv csw_snp_mcast_formal.sv --top csw_snp_mcast_formal -G ENTRIES=8 -G NUM_AGENTS=3 -G NUM_PORTS=3
prep -top csw_snp_mcast_formal
memory_map
opt -fast

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_snp_mcast.sv rtl/core/csw_snp_mcast.sv
csw_snp_mcast_props.sv dv/formal/csw_snp_mcast_props.sv
csw_snp_mcast_formal.sv dv/formal/csw_snp_mcast_formal.sv
