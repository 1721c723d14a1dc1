+incdir+rtl/pkg
rtl/pkg/csw_pkg.sv
rtl/prim/csw_prio_arb.sv
rtl/prim/csw_rr_arb.sv
rtl/prim/csw_fifo.sv
rtl/core/csw_coh_net.sv
dv/unit/coh_net/csw_coh_net_tb.sv
