-f dv/formal/units.f
dv/formal/tb_fel_formal_units.sv
