[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang kdb_cf_pkg.sv kdb_cf_regs.sv kdb_cf_pages_fv.sv --top kdb_cf_pages_fv
prep -top kdb_cf_pages_fv

[files]
rtl/cf/kdb_cf_pkg.sv
rtl/cf/kdb_cf_regs.sv
dv/cf/formal/pages/kdb_cf_pages_fv.sv
