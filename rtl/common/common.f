rtl/common/hyd_pkg.sv
rtl/common/hyd_secded_pkg.sv
rtl/common/hyd_macro_pkg.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/hyd_fifo.sv
rtl/common/hyd_rr_arb.sv
rtl/common/hyd_sync.sv
rtl/common/hyd_rst_sync.sv
rtl/common/hyd_ram_1p.sv
rtl/common/hyd_ram_1r1w.sv
rtl/common/hyd_secded_enc.sv
rtl/common/hyd_secded_dec.sv
rtl/common/hyd_data_array.sv
