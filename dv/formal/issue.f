-f dv/formal/sizes.f
rtl/fel_pkg.sv
rtl/fel_pipe_pkg.sv
rtl/fel_ingress_queue.sv
rtl/fel_wait_table_wake.sv
rtl/fel_wait_hold.sv
rtl/fel_ingress_wait.sv
rtl/fel_ingress_scrub.sv
rtl/fel_dma_admit.sv
rtl/fel_ingress_request.sv
rtl/fel_ingress_maint.sv
rtl/fel_ingress_history.sv
rtl/fel_ingress.sv
rtl/fel_flush.sv
dv/formal/fel_formal_reset_start.sv
dv/formal/fel_issue_formal.sv
