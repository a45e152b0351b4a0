rtl/macros/fakeram_64x20.sv
rtl/macros/fakeregfile_128x64.sv
