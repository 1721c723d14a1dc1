-f rtl/csw_base.f
rtl/core/csw_coh_net.sv
dv/unit/coh_net/csw_coh_net_tb.sv
