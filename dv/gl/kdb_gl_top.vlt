`verilator_config

// Reach only the ports of the wrapper from the testbench
public_flat_rw -module "kdb_gl_top" -var "*"
