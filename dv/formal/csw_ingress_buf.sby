# Ingress buffer slots: a flit is stored only into a free slot, every free
# names a slot in use, no slot is freed twice, the free mask is exact and the
# frees are counted per rx VC for the credit return
# vcs1: 64 slots, 1 VC per class, bounded (BMC, 7 cycles from reset)
[tasks]
vcs1

[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/fakeregfile_64x64.sv rtl/csw_ram_1r1w.sv rtl/csw_ingress_buf.sv csw_ingress_buf_props.sv csw_ingress_buf_formal.sv --top csw_ingress_buf_formal -G VCS_PER_CLASS=1
prep -top csw_ingress_buf_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/fakeregfile_64x64.sv rtl/prim/models/fakeregfile_64x64.sv
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_ingress_buf.sv rtl/core/csw_ingress_buf.sv
csw_ingress_buf_props.sv dv/formal/csw_ingress_buf_props.sv
csw_ingress_buf_formal.sv dv/formal/csw_ingress_buf_formal.sv
