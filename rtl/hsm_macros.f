rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeregfile_128x64.sv
