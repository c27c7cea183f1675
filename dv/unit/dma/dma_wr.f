rtl/fel_pkg.sv
rtl/fel_pipe_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/fel_ram_1r1w.sv
rtl/fel_dma_check.sv
rtl/fel_dma_beat.sv
rtl/fel_dma_wbuf.sv
rtl/fel_dma_wr.sv
dv/unit/dma/tb_fel_dma_wr.sv
