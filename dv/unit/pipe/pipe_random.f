+incdir+dv/unit/pipe
rtl/fel_pkg.sv
rtl/fel_pipe_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/fel_ram_1r1w.sv
rtl/fel_plru.sv
rtl/fel_tagdir.sv
rtl/fel_pipe_ahead.sv
rtl/fel_pipe_decide.sv
rtl/fel_pipe.sv
dv/unit/pipe/tb_fel_pipe_random.sv
