rtl/lib/cie_ram_1r1w_macro.sv
rtl/lib/cie_ram_1p_macro.sv
syn/macros/fakeregfile_128x64.sv
syn/macros/fakeregfile_64x64.sv
syn/macros/fakeregfile_32x46.sv
syn/macros/fakeram7_128x64.sv
syn/macros/fakeram_32x46.sv
syn/macros/fakeram_256x128.sv
syn/macros/fakeram7_64x256.sv
