[tasks]
spacing
rules
cover

[options]
spacing: mode prove
spacing: depth 6
rules: mode prove
rules: depth 8
cover: mode cover
cover: depth 40

[engines]
spacing: smtbmc yices
rules: smtbmc yices
cover: smtbmc yices

[script]
spacing: read_slang kdb_tx_pkg.sv kdb_tx_sequencer.sv kdb_tx_seq_fv.sv --top kdb_tx_seq_fv -G PART=1
rules: read_slang kdb_tx_pkg.sv kdb_tx_sequencer.sv kdb_tx_seq_fv.sv --top kdb_tx_seq_fv -G PART=2
cover: read_slang kdb_tx_pkg.sv kdb_tx_sequencer.sv kdb_tx_seq_fv.sv --top kdb_tx_seq_fv
prep -top kdb_tx_seq_fv

[files]
rtl/tx/kdb_tx_pkg.sv
rtl/tx/kdb_tx_sequencer.sv
dv/formal/tx_seq/kdb_tx_seq_fv.sv
