# Waiting bound of aged pairs in a 3x3 allocator, kept out of CI for its run time
# reserve3: as alloc3 with the waiting bound of aged pairs (60 cycles) and the room flags free, unbounded (PDR)
[tasks]
reserve3

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc_credit.sv rtl/csw_alloc.sv csw_alloc_props.sv csw_alloc_turn_props.sv csw_alloc_reserve_props.sv csw_alloc_formal.sv --top csw_alloc_formal -G NUM_IN=3 -G NUM_OUT=3 -G VCS_PER_CLASS=1 -G RESERVE_BOUND=1
prep -top csw_alloc_formal
cutpoint -noscopeinfo w:u_alloc.room w:u_alloc.room_any

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_alloc_match.sv rtl/core/csw_alloc_match.sv
rtl/csw_alloc_reserve.sv rtl/core/csw_alloc_reserve.sv
rtl/csw_alloc_credit.sv rtl/core/csw_alloc_credit.sv
rtl/csw_alloc.sv rtl/core/csw_alloc.sv
csw_alloc_match_props.sv dv/formal/csw_alloc_match_props.sv
csw_alloc_match_formal.sv dv/formal/csw_alloc_match_formal.sv
csw_alloc_props.sv dv/formal/csw_alloc_props.sv
csw_alloc_formal.sv dv/formal/csw_alloc_formal.sv
csw_alloc_turn_props.sv dv/formal/csw_alloc_turn_props.sv
csw_alloc_reserve_props.sv dv/formal/csw_alloc_reserve_props.sv
