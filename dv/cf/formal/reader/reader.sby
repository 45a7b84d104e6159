[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang kdb_cf_pkg.sv kdb_cf_clutter_reader.sv kdb_cf_reader_fv.sv --top kdb_cf_reader_fv
prep -top kdb_cf_reader_fv

[files]
rtl/cf/kdb_cf_pkg.sv
rtl/cf/kdb_cf_clutter_reader.sv
dv/cf/formal/reader/kdb_cf_reader_fv.sv
