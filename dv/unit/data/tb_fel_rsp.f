rtl/fel_pkg.sv
rtl/fel_rsp.sv
dv/unit/data/tb_fel_rsp.sv
