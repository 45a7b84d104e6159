[tasks]
sets
order
cover

[options]
sets: mode prove
sets: depth 3
order: mode prove
order: depth 2
cover: mode cover
cover: depth 14

[engines]
sets: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
sets: read_slang kdb_pkg.sv kdb_desc_queue.sv kdb_line_seq.sv kdb_line_seq_fv.sv --top kdb_line_seq_fv -G PART=1
order: read_slang kdb_pkg.sv kdb_desc_queue.sv kdb_line_seq.sv kdb_line_seq_fv.sv --top kdb_line_seq_fv -G PART=2 -G LINE_ENTRIES=2
cover: read_slang kdb_pkg.sv kdb_desc_queue.sv kdb_line_seq.sv kdb_line_seq_fv.sv --top kdb_line_seq_fv -G PART=1
prep -top kdb_line_seq_fv

[files]
rtl/kdb_pkg.sv
rtl/kdb_desc_queue.sv
rtl/kdb_line_seq.sv
dv/formal/line_seq/kdb_line_seq_fv.sv
