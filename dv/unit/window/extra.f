// The shared random source, and the ASAP7 mapping of the RAM wrapper with the
// macro models, so the pair merge runs on the macro shapes
dv/unit/common/tb_rng_pkg.sv
-DGV_ASAP7
rtl/asap7/gv_fakeram_1rw_model.sv
rtl/asap7/fakeram7_64x21.sv
rtl/asap7/fakeram7_64x25.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram7_128x64.sv
rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeram7_256x34.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
