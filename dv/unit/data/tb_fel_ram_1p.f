rtl/fel_ram_1p.sv
rtl/macros/fakeram7_2048x39.sv
dv/unit/data/tb_fel_ram_1p.sv
