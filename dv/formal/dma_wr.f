-f dv/formal/sizes.f
rtl/fel_pkg.sv
dv/formal/fel_formal_pkg.sv
dv/formal/fel_formal_reset_start.sv
rtl/macros/fakeregfile_128x64.sv
rtl/fel_ram_1r1w.sv
rtl/fel_dma_check.sv
rtl/fel_dma_beat.sv
rtl/fel_dma_wbuf.sv
rtl/fel_dma_wr.sv
dv/formal/fel_dma_wr_formal.sv
