`verilator_config
// The package holds every shared constant; a given build does not read all of them
lint_off -rule UNUSEDPARAM -file "*fel_pkg.sv"
// Package helper functions take whole entries and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*fel_pkg.sv"
// The ingress and coherence-table idle flags serve their unit testbenches and have no reader
// in the top
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'ingress_idle'*"
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'ctab_idle'*"
// The reservation-table occupancy serves its assertions and unit testbench
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'rsv_valid'*"
// The DMA fields of the data command (its low 36 bits) and of a miss allocation (its low ten bits)
// have no reader until the DMA port is built
lint_off -rule UNUSEDSIGNAL -file "*fel_data.sv" -match "*'i_cmd'[35:0]*"
lint_off -rule UNUSEDSIGNAL -file "*fel_mshr.sv" -match "*'i_alloc'[9:0]*"
// The pipeline's DMA outputs (merge target, write buffer reads, performed writes) have no reader
// until the DMA port is built
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'mshr_merge_dma'*"
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'data_wbuf_p1'*"
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'data_wbuf_p2'*"
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'dma_wr_done'*"
