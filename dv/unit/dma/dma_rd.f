rtl/fel_pkg.sv
rtl/fel_dma_check.sv
rtl/fel_dma_beat.sv
rtl/fel_dma_rbuf.sv
rtl/fel_dma_rd.sv
dv/unit/dma/tb_fel_dma_rd.sv
