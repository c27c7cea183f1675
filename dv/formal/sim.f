-f dv/formal/formal.f
dv/formal/tb_fel_l2_formal.sv
