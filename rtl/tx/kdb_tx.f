// Transmit sequencer, paths relative to this file (read with -F)
kdb_tx_pkg.sv
../kdb_rst_sync.sv
kdb_tx_fault_sync.sv
kdb_tx_event_ram.sv
kdb_tx_tables.sv
kdb_tx_regs.sv
kdb_tx_sequencer.sv
../kdb_isqrt.sv
../kdb_split_mul.sv
kdb_tx_dot_mul.sv
kdb_tx_delay_calc.sv
kdb_tx_fire_channel.sv
kdb_tx_fire.sv
kdb_tx.sv
