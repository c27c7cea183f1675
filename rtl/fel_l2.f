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
rtl/fel_ram_1r1w.sv
rtl/fel_plru.sv
rtl/fel_tagdir.sv
rtl/fel_reservation_table.sv
rtl/fel_pipe_ahead.sv
rtl/fel_pipe_decide.sv
rtl/fel_pipe.sv
rtl/fel_secded_pkg.sv
rtl/fel_secded_enc.sv
rtl/fel_secded_dec.sv
rtl/fel_ram_1p.sv
rtl/fel_atomic_alu.sv
rtl/fel_data_merge.sv
rtl/fel_data_lane.sv
rtl/fel_data_ecc_report.sv
rtl/fel_data.sv
rtl/fel_rr_pick.sv
rtl/fel_sat_counter.sv
rtl/fel_mshr_store.sv
rtl/fel_wbuf_store.sv
rtl/fel_mshr_read.sv
rtl/fel_mshr_fill.sv
rtl/fel_mshr_copy.sv
rtl/fel_mshr.sv
rtl/fel_wbuf.sv
rtl/fel_ctab.sv
rtl/fel_creq.sv
rtl/fel_sink.sv
rtl/fel_rsp.sv
rtl/fel_csr_pkg.sv
rtl/fel_error_counters.sv
rtl/fel_ecc_log.sv
rtl/fel_dma_error_log.sv
rtl/fel_class_regs.sv
rtl/fel_csr.sv
rtl/fel_flush.sv
rtl/fel_dma_check.sv
rtl/fel_dma_beat.sv
rtl/fel_dma_rbuf.sv
rtl/fel_dma_wbuf.sv
rtl/fel_dma_rd.sv
rtl/fel_dma_wr.sv
rtl/fel_l2.sv
