// Layout transmit sequencer, 16 elements
-F kdb_tx.f
kdb_tx_layout.sv
