`verilator_config

// The fire unit's assertions sample the fault clear on the clock to check
// the pulser outputs under it, which the linter counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*/kdb_tx_fire.sv" -match "*'clear_n'*"

// The fault clamp's release chain drives the asynchronous clear of the pulser
// flops, and the chain's own assertions sample it on the clock
lint_off -rule SYNCASYNCNET -file "*/kdb_tx_fault_sync.sv"
