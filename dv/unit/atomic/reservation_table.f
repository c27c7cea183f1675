rtl/fel_pkg.sv
rtl/fel_reservation_table.sv
dv/unit/atomic/tb_fel_reservation_table.sv
