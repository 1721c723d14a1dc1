# M14: widening the add cast only grows the unsigned sum past the bits kept,
# so the next-state logic is combinationally equal and sat closes it.
[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg gold/rtl/pkg/csw_pkg.sv gold/rtl/prim/csw_prio_arb.sv gold/rtl/core/csw_err.sv --top csw_err -G NUM_SRC=2 -G NUM_RX=1
prep -top csw_err
memory -nomap

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg gate/rtl/pkg/csw_pkg.sv gate/rtl/prim/csw_prio_arb.sv gate/rtl/core/csw_err.sv --top csw_err -G NUM_SRC=2 -G NUM_RX=1
prep -top csw_err
memory -nomap

[strategy sat]
use sat
depth 5
