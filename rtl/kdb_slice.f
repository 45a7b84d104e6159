// Product slice, paths relative to this file (read with -F)
kdb_pkg.sv
kdb_lagrange_rom.sv
kdb_ram_sp.sv
kdb_rst_sync.sv
kdb_regs.sv
kdb_desc_queue.sv
kdb_line_seq.sv
kdb_isqrt.sv
kdb_setup_mul.sv
kdb_ctx_setup.sv
kdb_delay_engine.sv
kdb_delay_gen.sv
kdb_sample_buf.sv
kdb_interp_apod.sv
kdb_adder_tree.sv
kdb_cascade.sv
kdb_beam_sum.sv
kdb_split_mul.sv
kdb_rsqrt_rom.sv
kdb_rsqrt.sv
kdb_coh_weight.sv
kdb_coherence.sv
kdb_sine_rom.sv
kdb_nco_mixer.sv
kdb_cic.sv
kdb_fir.sv
kdb_out_fifo.sv
kdb_baseband.sv
kdb_slice.sv
