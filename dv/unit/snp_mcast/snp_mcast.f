+incdir+rtl/pkg
rtl/pkg/csw_pkg.sv
rtl/prim/csw_prio_arb.sv
rtl/prim/csw_rr_arb.sv
rtl/prim/csw_ram_1r1w.sv
rtl/prim/models/fakeregfile_128x64.sv
rtl/prim/models/fakeregfile_32x46.sv
rtl/prim/models/fakeregfile_64x64.sv
rtl/core/csw_snp_mcast.sv
dv/unit/snp_mcast/csw_snp_mcast_tb.sv
