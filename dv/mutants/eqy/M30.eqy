# M30: the reset value of an input's route register is never read, because
# the crossbar reads it only for a flit the ingress streams after a grant,
# and every grant writes the register first.
[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg gold/rtl/pkg/csw_pkg.sv gold/rtl/prim/csw_prio_arb.sv gold/rtl/prim/csw_rr_arb.sv gold/rtl/core/csw_alloc_credit.sv gold/rtl/core/csw_fab_first.sv --unroll-limit=100000 --top csw_fab_first -G NUM_PORTS=16 -G NUM_MIDDLE=2 -G VCS_PER_CLASS=1 -G FLIT_W=4
prep -top csw_fab_first
memory -nomap

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg gate/rtl/pkg/csw_pkg.sv gate/rtl/prim/csw_prio_arb.sv gate/rtl/prim/csw_rr_arb.sv gate/rtl/core/csw_alloc_credit.sv gate/rtl/core/csw_fab_first.sv --unroll-limit=100000 --top csw_fab_first -G NUM_PORTS=16 -G NUM_MIDDLE=2 -G VCS_PER_CLASS=1 -G FLIT_W=4
prep -top csw_fab_first
memory -nomap

[strategy sat]
use sat
depth 5
