rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_128x64.sv
