[tasks]
stream
writer
cover

[options]
stream: mode prove
stream: depth 10
writer: mode prove
writer: depth 8
cover: mode cover
cover: depth 24

[engines]
stream: smtbmc yices
writer: abc pdr
cover: smtbmc yices

[script]
stream: read_slang kdb_pkg.sv kdb_ram_sp.sv kdb_out_fifo.sv kdb_out_fifo_fv.sv --top kdb_out_fifo_fv -G PART=1
writer: read_slang kdb_pkg.sv kdb_ram_sp.sv kdb_out_fifo.sv kdb_out_fifo_fv.sv --top kdb_out_fifo_fv -G PART=2
cover: read_slang kdb_pkg.sv kdb_ram_sp.sv kdb_out_fifo.sv kdb_out_fifo_fv.sv --top kdb_out_fifo_fv
prep -top kdb_out_fifo_fv

[files]
rtl/kdb_pkg.sv
rtl/kdb_ram_sp.sv
rtl/kdb_out_fifo.sv
dv/formal/out_fifo/kdb_out_fifo_fv.sv
