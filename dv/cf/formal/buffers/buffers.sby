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
prove: read_slang -D SYNTHESIS kdb_cf_pkg.sv kdb_ram_sp.sv kdb_cf_ingest_buffers.sv kdb_cf_ingest.sv kdb_cf_ens_mem.sv kdb_cf_clutter_reader.sv kdb_cf_buffers_fv.sv --top kdb_cf_buffers_fv
cover: read_slang kdb_cf_pkg.sv kdb_ram_sp.sv kdb_cf_ingest_buffers.sv kdb_cf_ingest.sv kdb_cf_ens_mem.sv kdb_cf_clutter_reader.sv kdb_cf_buffers_fv.sv --top kdb_cf_buffers_fv
prep -top kdb_cf_buffers_fv

[files]
rtl/cf/kdb_cf_pkg.sv
rtl/kdb_ram_sp.sv
rtl/cf/kdb_cf_ingest_buffers.sv
rtl/cf/kdb_cf_ingest.sv
rtl/cf/kdb_cf_ens_mem.sv
rtl/cf/kdb_cf_clutter_reader.sv
dv/cf/formal/buffers/kdb_cf_buffers_fv.sv
