`verilator_config

// Reach only the ports of the testbench top from cocotb
public_flat_rw -module "kdb_tx_tb" -var "*"
