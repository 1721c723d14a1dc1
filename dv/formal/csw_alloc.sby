# Allocator: one grant per output and per input, a granted message keeps its
# output until its tail, and a pair held at the aged level is granted within
# NUM_IN * NUM_OUT cycles, and an aged pair with room whenever its output is
# free is granted within NUM_OUT * MAX_MSG_FLITS * (NUM_IN + 1) cycles
# match3: request and grant stages, 3 inputs and 3 outputs, aged pairs held until granted, unbounded (PDR)
# free3: as match3 with aged pairs free to drop, unbounded (PDR)
# free4: as free3 with 4 inputs and 4 outputs, unbounded (PDR)
# alloc3: whole allocator, 3 inputs, 3 outputs, 1 VC per class, aged classes of a pair in turns, unbounded (PDR)
# alloc3r: as alloc3 with the flat fabric's registered grant, no head granted twice, streams apart, unbounded (PDR)
# reserve2: as alloc3 at 2 inputs and 2 outputs with the waiting bound of aged pairs (30 cycles)
# and the room flags free, unbounded (PDR)
# reserve2r: as reserve2 with the flat fabric's registered grant, unbounded (PDR)
[tasks]
match3
free3
free4
alloc3
alloc3r
reserve2
reserve2r

[options]
mode prove

[engines]
abc pdr

[script]
match3: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv csw_alloc_match_props.sv csw_alloc_match_formal.sv --top csw_alloc_match_formal -G NUM_IN=3 -G NUM_OUT=3
free3: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv csw_alloc_match_props.sv csw_alloc_match_formal.sv --top csw_alloc_match_formal -G NUM_IN=3 -G NUM_OUT=3 -G HOLD_AGED=0
free4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv csw_alloc_match_props.sv csw_alloc_match_formal.sv --top csw_alloc_match_formal -G NUM_IN=4 -G NUM_OUT=4 -G HOLD_AGED=0
alloc3: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc_credit.sv rtl/csw_alloc.sv csw_alloc_props.sv csw_alloc_turn_props.sv csw_alloc_formal.sv --top csw_alloc_formal -G NUM_IN=3 -G NUM_OUT=3 -G VCS_PER_CLASS=1 -G TURNS=1
alloc3r: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc_credit.sv rtl/csw_alloc.sv csw_alloc_props.sv csw_alloc_turn_props.sv csw_alloc_formal.sv --top csw_alloc_formal -G NUM_IN=3 -G NUM_OUT=3 -G VCS_PER_CLASS=1 -G GNT_REG=1
reserve2: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc_credit.sv rtl/csw_alloc.sv csw_alloc_props.sv csw_alloc_turn_props.sv csw_alloc_reserve_props.sv csw_alloc_formal.sv --top csw_alloc_formal -G NUM_IN=2 -G NUM_OUT=2 -G VCS_PER_CLASS=1 -G RESERVE_BOUND=1
reserve2r: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc_credit.sv rtl/csw_alloc.sv csw_alloc_props.sv csw_alloc_turn_props.sv csw_alloc_reserve_props.sv csw_alloc_formal.sv --top csw_alloc_formal -G NUM_IN=2 -G NUM_OUT=2 -G VCS_PER_CLASS=1 -G RESERVE_BOUND=1 -G GNT_REG=1
match3: prep -top csw_alloc_match_formal
free3: prep -top csw_alloc_match_formal
free4: prep -top csw_alloc_match_formal
alloc3: prep -top csw_alloc_formal
alloc3r: prep -top csw_alloc_formal
reserve2: prep -top csw_alloc_formal
reserve2r: prep -top csw_alloc_formal
reserve2: cutpoint -noscopeinfo w:u_alloc.room w:u_alloc.room_any
reserve2r: cutpoint -noscopeinfo w:u_alloc.room w:u_alloc.room_any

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
