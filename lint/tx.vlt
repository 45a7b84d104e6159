`verilator_config

// The fire unit's assertions sample the fault clear on the clock to check
// the pulser outputs under it, which the linter counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*/kdb_tx_fire.sv" -match "*'clear_n'*"

// The fault clamp's release chain drives the asynchronous clear of the pulser
// flops, and the chain's own assertions sample it on the clock
lint_off -rule SYNCASYNCNET -file "*/kdb_tx_fault_sync.sv"

// The layout build holds 16 of the 64 elements that the element index
// addresses. The calculator writes only the elements that exist, so the upper
// index bits are zero wherever the shadow delays and the write check index
// their arrays.
lint_off -rule WIDTHTRUNC -file "*/kdb_tx_fire.sv" -match "Bit extraction of var*requires 4 bit index, not 6 bits*"
lint_off -rule WIDTHTRUNC -file "*/kdb_tx_delay_calc.sv" -match "Bit extraction of var*requires 4 bit index, not 6 bits*"
