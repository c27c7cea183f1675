+incdir+dv/tb
dv/tb/fel_tb_pkg.sv
dv/tb/fel_handshake_checker.sv
dv/tb/fel_apb_checker.sv
dv/tb/fel_tb.sv
