+incdir+rtl/pkg
rtl/pkg/csw_pkg.sv
rtl/prim/csw_rst_sync.sv
rtl/prim/csw_prio_arb.sv
rtl/prim/csw_rr_arb.sv
rtl/prim/csw_fifo.sv
rtl/prim/csw_ram_1r1w.sv
rtl/prim/csw_ram_1p.sv
rtl/prim/models/csw_ram_model_pkg.sv
rtl/prim/models/fakeram7_128x64.sv
rtl/prim/models/fakeram7_2048x39.sv
rtl/prim/models/fakeram7_256x256.sv
rtl/prim/models/fakeram7_256x32.sv
rtl/prim/models/fakeram7_64x256.sv
rtl/prim/models/fakeregfile_128x64.sv
rtl/prim/models/fakeregfile_32x46.sv
rtl/prim/models/fakeregfile_64x64.sv
