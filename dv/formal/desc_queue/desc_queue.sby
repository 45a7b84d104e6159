[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang kdb_pkg.sv kdb_desc_queue.sv kdb_desc_queue_fv.sv --top kdb_desc_queue_fv
prep -top kdb_desc_queue_fv

[files]
rtl/kdb_pkg.sv
rtl/kdb_desc_queue.sv
dv/formal/desc_queue/kdb_desc_queue_fv.sv
