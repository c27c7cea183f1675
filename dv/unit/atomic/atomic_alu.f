rtl/fel_pkg.sv
rtl/fel_atomic_alu.sv
dv/unit/atomic/tb_fel_atomic_alu.sv
