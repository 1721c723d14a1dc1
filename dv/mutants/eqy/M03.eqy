# M03: reset-value mutant, so the proof starts from reset. Each side is
# simulated through one reset cycle and that state becomes its initial
# state (reset constrained at the start), and sby runs k-induction.
# This setup ran past 10 minutes without closing, so it is undecided.
[options]
splitnets on

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg gold/rtl/pkg/csw_pkg.sv gold/rtl/prim/csw_prio_arb.sv gold/rtl/prim/csw_ram_1r1w.sv gold/rtl/core/csw_egress_buf.sv --top csw_egress_buf -G NUM_VCS=2 -G FLIT_W=8
prep -top csw_egress_buf
memory -nomap
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg gate/rtl/pkg/csw_pkg.sv gate/rtl/prim/csw_prio_arb.sv gate/rtl/prim/csw_ram_1r1w.sv gate/rtl/core/csw_egress_buf.sv --top csw_egress_buf -G NUM_VCS=2 -G FLIT_W=8
prep -top csw_egress_buf
memory -nomap
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match ports]
gold-nomatch *
gate-nomatch *

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
