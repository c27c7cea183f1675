rtl/fel_pkg.sv
rtl/fel_sat_counter.sv
rtl/fel_csr.sv
dv/unit/csr/tb_fel_csr.sv
