rtl/fel_pkg.sv
rtl/fel_rr_pick.sv
rtl/fel_mshr_store.sv
rtl/fel_wbuf_store.sv
rtl/fel_mshr_read.sv
rtl/fel_mshr_fill.sv
rtl/fel_mshr_copy.sv
rtl/fel_mshr.sv
rtl/fel_wbuf.sv
dv/unit/axi/tb_fel_axi_pkg.sv
dv/unit/axi/tb_fel_axi_mem.sv
dv/unit/axi/tb_fel_axi.sv
