-f dv/formal/sizes.f
rtl/fel_pkg.sv
dv/formal/fel_formal_pkg.sv
dv/formal/fel_formal_reset_start.sv
rtl/fel_dma_check.sv
rtl/fel_dma_beat.sv
rtl/fel_dma_rbuf.sv
rtl/fel_dma_rd.sv
dv/formal/fel_dma_rd_formal.sv
