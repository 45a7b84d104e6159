[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang kdb_tx_pkg.sv kdb_tx_tables.sv kdb_tx_regs.sv kdb_tx_regs_fv.sv --top kdb_tx_regs_fv
prep -top kdb_tx_regs_fv

[files]
rtl/tx/kdb_tx_pkg.sv
rtl/tx/kdb_tx_tables.sv
rtl/tx/kdb_tx_regs.sv
dv/formal/tx_regs/kdb_tx_regs_fv.sv
