rtl/fel_pkg.sv
rtl/fel_sat_counter.sv
rtl/fel_csr_pkg.sv
rtl/fel_error_counters.sv
rtl/fel_ecc_log.sv
rtl/fel_dma_error_log.sv
rtl/fel_class_regs.sv
rtl/fel_csr.sv
dv/unit/csr/tb_fel_csr.sv
