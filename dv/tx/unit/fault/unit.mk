# Fault synchronizer unit test

TX_FAULT_DIR := dv/tx/unit/fault
TX_FAULT_BUILD := $(BUILD)/tx/fault
TX_FAULT_RTL := rtl/kdb_rst_sync.sv rtl/tx/kdb_tx_fault_sync.sv
TX_FAULT_TB := $(TX_FAULT_DIR)/tb_kdb_tx_fault_sync.sv

UNIT_TESTS += test-tx-fault

# Run the directed pulses and resets in the simulator
.PHONY: test-tx-fault
test-tx-fault:
	@mkdir -p $(TX_FAULT_BUILD)
	@rm -f $(TX_FAULT_BUILD)/sim.log
	@status=0; extra=0; log=$(TX_FAULT_BUILD)/sim.log; \
	echo "test-tx-fault: simulating, log in $$log"; \
	$(SIM_SV) $(SIM_SV_FLAGS) $(TX_FAULT_RTL) $(TX_FAULT_TB) \
	  $(SIM_TOP) tb_kdb_tx_fault_sync $(SIM_SEED) 1 > $$log 2>&1 \
	  || { status=1; extra=1; echo "simulator reported an error"; }; \
	grep -E "^(pass|FAIL) |^watchdog|ERROR|Error" $$log | head -n 60 || true; \
	awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' $$log || status=1; \
	exit $$status
