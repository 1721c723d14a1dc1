# M11: the header copy's write enable at body-flit stores. The miter holds
# the error queue once, beside flags that say where the M11 copy's header RAM
# agrees with the queue's own, under the ingress's rules, and asserts that
# every header read finds its slot equal. prove is an unbounded proof
# (k-induction) at the shipped 64 slots. Run by prove.sh M11.
[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I pkg pkg/csw_pkg.sv prim/fakeregfile_64x64.sv prim/csw_ram_1r1w.sv csw_ingress_err.sv M11_miter.sv --top csw_ingress_err_miter
prep -top csw_ingress_err_miter
opt -fast

[files]
pkg/csw_pkg.sv gold/rtl/pkg/csw_pkg.sv
pkg/csw_assert.svh gold/rtl/pkg/csw_assert.svh
prim/fakeregfile_64x64.sv gold/rtl/prim/models/fakeregfile_64x64.sv
prim/csw_ram_1r1w.sv gold/rtl/prim/csw_ram_1r1w.sv
csw_ingress_err.sv gold/rtl/core/csw_ingress_err.sv
M11_miter.sv M11_miter.sv
