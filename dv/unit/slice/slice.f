-f rtl/csw_base.f
rtl/core/csw_sf_secded_pkg.sv
rtl/core/csw_sf_secded_enc.sv
rtl/core/csw_sf_secded_dec.sv
rtl/core/csw_sf_bank.sv
rtl/core/csw_trk.sv
rtl/core/csw_trk_pend.sv
rtl/core/csw_sf_check.sv
rtl/core/csw_slice_arb.sv
rtl/core/csw_slice_decide.sv
rtl/core/csw_slice_core.sv
dv/unit/slice/csw_slice_smoke_tb.sv
