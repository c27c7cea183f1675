-f dv/formal/sizes.f
rtl/fel_pkg.sv
rtl/fel_pipe_pkg.sv
dv/formal/fel_formal_pkg.sv
dv/formal/fel_formal_reset_start.sv
rtl/fel_sink.sv
rtl/fel_ctab.sv
rtl/fel_rsp.sv
rtl/fel_wait_table_wake.sv
rtl/fel_wait_hold.sv
rtl/fel_ingress_wait.sv
rtl/fel_ingress_queue.sv
rtl/fel_ingress_scrub.sv
rtl/fel_dma_admit.sv
rtl/fel_ingress_request.sv
rtl/fel_ingress_maint.sv
rtl/fel_ingress_history.sv
rtl/fel_ingress.sv
dv/formal/fel_coh_formal.sv
dv/formal/fel_rsp_formal.sv
dv/formal/fel_wait_formal.sv
dv/formal/fel_ingress_formal.sv
