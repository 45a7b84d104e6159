`verilator_config

// Shared packages define constants for every unit, and each unit reads a subset
lint_off -rule UNUSEDPARAM -file "*/kdb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/kdb_lagrange_rom.sv"
lint_off -rule UNUSEDPARAM -file "*/kdb_tx_pkg.sv"

// Assertions sample the reset on the clock (disable iff, $past), which the
// linter counts as a synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The synchronizer chain shifts on the clock and its last stage is the
// asynchronous reset of the slice, which is the purpose of the wrapper
lint_off -rule SYNCASYNCNET -file "*/kdb_rst_sync.sv" -match "*chain*"

// A macro word is wider than the data it holds, so its top read bits are unused
lint_off -rule UNUSEDSIGNAL -file "*/kdb_ram_sp.sv" -match "*rd_full*"
