// Synthesis-only sources, read after a build's file list with SYNTHESIS defined
rtl/common/stf_ram_macro.sv
rtl/common/stf_ram_rf.sv
syn/macros/fakeram7_256x256.sv
syn/macros/fakeram7_2048x39.sv
syn/macros/fakeram7_64x256.sv
syn/macros/fakeram7_256x32.sv
syn/macros/fakeram7_256x34.sv
syn/macros/fakeram7_128x64.sv
syn/macros/fakeram7_64x21.sv
syn/macros/fakeram7_64x25.sv
syn/macros/fakeram7_64x28.sv
syn/macros/fakeram_256x128.sv
syn/macros/fakeram_256x64.sv
syn/macros/fakeram_32x46.sv
syn/macros/fakeram_512x8.sv
syn/macros/fakeram_64x20.sv
syn/macros/fakeram_64x22.sv
syn/macros/fakeregfile_128x64.sv
syn/macros/fakeregfile_64x64.sv
syn/macros/fakeregfile_32x46.sv
