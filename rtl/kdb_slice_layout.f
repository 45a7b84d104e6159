// Layout slice, 16 channels and 2 beams
-F kdb_slice.f
kdb_layout_control.sv
kdb_layout_ctx_setup.sv
kdb_layout_delay_gen.sv
kdb_layout_sample_buf.sv
kdb_layout_interp_apod.sv
kdb_layout_beam_sum.sv
kdb_layout_coherence.sv
kdb_layout_baseband.sv
kdb_slice_layout.sv
