// Layout slice, 16 channels and 2 beams
-F kdb_slice.f
kdb_slice_layout.sv
