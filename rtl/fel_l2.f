rtl/fel_pkg.sv
rtl/fel_ingress.sv
rtl/fel_pipe.sv
rtl/fel_data.sv
rtl/fel_mshr.sv
rtl/fel_wbuf.sv
rtl/fel_ctab.sv
rtl/fel_creq.sv
rtl/fel_sink.sv
rtl/fel_rsp.sv
rtl/fel_csr.sv
rtl/fel_l2.sv
