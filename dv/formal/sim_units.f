-f dv/formal/units.f
rtl/fel_rr_pick.sv
rtl/fel_mshr_store.sv
rtl/fel_mshr_read.sv
rtl/fel_mshr_fill.sv
rtl/fel_mshr_copy.sv
rtl/fel_mshr.sv
rtl/fel_wbuf_store.sv
rtl/fel_wbuf.sv
dv/formal/fel_mshr_formal.sv
dv/formal/tb_fel_formal_units.sv
