-f dv/formal/sizes.f
rtl/fel_pkg.sv
rtl/fel_pipe_pkg.sv
rtl/fel_ram_1r1w.sv
rtl/fel_plru.sv
rtl/fel_tagdir.sv
rtl/fel_pipe_ahead.sv
rtl/fel_pipe_decide.sv
rtl/fel_pipe.sv
dv/formal/fel_formal_reset_start.sv
dv/formal/fel_pipe_formal.sv
