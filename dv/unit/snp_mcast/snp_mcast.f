-f rtl/csw_base.f
rtl/core/csw_snp_mcast.sv
dv/unit/snp_mcast/csw_snp_mcast_tb.sv
