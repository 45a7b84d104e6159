// Color-flow processor, paths relative to this file (read with -F)
kdb_cf_pkg.sv
../kdb_ram_sp.sv
../kdb_rst_sync.sv
../kdb_split_mul.sv
kdb_cf_regs.sv
kdb_cf_ingest_buffers.sv
kdb_cf_ingest.sv
kdb_cf_ens_mem.sv
kdb_cf_clutter_reader.sv
kdb_cf_clutter_lane.sv
kdb_cf_clutter.sv
kdb_cf_autocorr_window.sv
kdb_cf_autocorr.sv
kdb_cf_delay.sv
kdb_cf_cordic.sv
kdb_cf_log2_rom.sv
kdb_cf_log2.sv
kdb_cf_exp2_rom.sv
kdb_cf_exp2.sv
kdb_cf_estimate.sv
kdb_cf_out.sv
kdb_cf.sv
