rtl/fel_pkg.sv
rtl/fel_ctab.sv
rtl/fel_creq.sv
rtl/fel_sink.sv
dv/unit/coh/tb_fel_coh.sv
