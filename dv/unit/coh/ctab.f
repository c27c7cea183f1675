rtl/fel_pkg.sv
rtl/fel_ctab.sv
dv/unit/coh/tb_fel_ctab.sv
