`verilator_config

// The color-flow package defines constants for every unit, and each unit reads a subset
lint_off -rule UNUSEDPARAM -file "*/kdb_cf_pkg.sv"
