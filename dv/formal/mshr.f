-f dv/formal/sizes.f
rtl/fel_pkg.sv
dv/formal/fel_formal_pkg.sv
dv/formal/fel_formal_reset_start.sv
rtl/fel_rr_pick.sv
rtl/fel_mshr_store.sv
rtl/fel_mshr_read.sv
rtl/fel_mshr_fill.sv
rtl/fel_mshr_copy.sv
rtl/fel_mshr.sv
rtl/fel_wbuf_store.sv
rtl/fel_wbuf.sv
dv/formal/fel_mshr_formal.sv
