`verilator_config
// The package holds every shared constant; a given build does not read all of them
lint_off -rule UNUSEDPARAM -file "*fel_pkg.sv"
// Package helper functions take whole entries and read only some fields
lint_off -rule UNUSEDSIGNAL -file "*fel_pkg.sv"
// The flush walker is not built yet, so the flush controls and the idle flags that its done
// condition needs have no reader in the top
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'flush_*"
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'*_idle'*"
lint_off -rule UNUSEDSIGNAL -file "*fel_l2.sv" -match "*'maint_ready'*"
