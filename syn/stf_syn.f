// Synthesis-only sources, read after a build's file list with SYNTHESIS defined
rtl/common/stf_ram_macro.sv
syn/macros/fakeram7_256x256.sv
syn/macros/fakeram7_2048x39.sv
syn/macros/fakeram7_64x256.sv
syn/macros/fakeram7_256x32.sv
syn/macros/fakeram7_256x34.sv
syn/macros/fakeram7_128x64.sv
syn/macros/fakeram7_64x21.sv
syn/macros/fakeram7_64x25.sv
syn/macros/fakeram7_64x28.sv
syn/macros/fakeregfile_128x64.sv
