[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24
multiclock on

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --blackboxed-module kdb_tx_fault_sync kdb_tx_pkg.sv kdb_rst_sync.sv kdb_tx_fault_sync.sv kdb_tx_fire_channel.sv kdb_tx_fire.sv kdb_tx_clamp_fv.sv --top kdb_tx_clamp_fv
read_verilog -sv -overwrite kdb_tx_fault_sync.sv
prep -top kdb_tx_clamp_fv

[files]
rtl/tx/kdb_tx_pkg.sv
rtl/kdb_rst_sync.sv
rtl/tx/kdb_tx_fault_sync.sv
rtl/tx/kdb_tx_fire_channel.sv
rtl/tx/kdb_tx_fire.sv
dv/formal/tx_clamp/kdb_tx_clamp_fv.sv
