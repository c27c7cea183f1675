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
// The DMA units' idle flags serve their unit testbenches
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'dma_*_idle'*"
