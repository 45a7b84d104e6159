# Transmit sequencer top-level smoke and reset tests

TX_SMOKE_DIR := dv/tx/unit/top
TX_SMOKE_BUILD := $(BUILD)/tx/smoke
TX_SMOKE_TB := $(TX_SMOKE_DIR)/tb_kdb_tx_smoke.sv
TX_RESET_BUILD := $(BUILD)/tx/reset
TX_RESET_TB := $(TX_SMOKE_DIR)/tb_kdb_tx_reset.sv

UNIT_TESTS += test-tx-smoke

# Run the block alone with the event page macro models, one event played twice
.PHONY: test-tx-smoke
test-tx-smoke:
	@mkdir -p $(TX_SMOKE_BUILD)
	@rm -f $(TX_SMOKE_BUILD)/sim.log
	@status=0; extra=0; log=$(TX_SMOKE_BUILD)/sim.log; \
	echo "test-tx-smoke: simulating, log in $$log"; \
	$(SIM_SV) $(SIM_SV_FLAGS) +define+KDB_MACROS $(RTL_DIR)/macros/fakeram7_256x256.sv -F $(TX_F) \
	  $(TX_SMOKE_TB) $(SIM_TOP) tb_kdb_tx_smoke $(SIM_SEED) 1 > $$log 2>&1 \
	  || { status=1; extra=1; echo "simulator reported an error"; }; \
	grep -E "^(pass|FAIL|  error|start word|event [01] at|expected delays)|ERROR|Error" $$log | head -n 40 || true; \
	awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' $$log || status=1; \
	exit $$status

UNIT_TESTS += test-tx-reset

# Run two linked instances through resets and a fault between clock edges
.PHONY: test-tx-reset
test-tx-reset:
	@mkdir -p $(TX_RESET_BUILD)
	@rm -f $(TX_RESET_BUILD)/sim.log
	@status=0; extra=0; log=$(TX_RESET_BUILD)/sim.log; \
	echo "test-tx-reset: simulating, log in $$log"; \
	$(SIM_SV) $(SIM_SV_FLAGS) +define+KDB_MACROS $(RTL_DIR)/macros/fakeram7_256x256.sv -F $(TX_F) \
	  $(TX_RESET_TB) $(SIM_TOP) tb_kdb_tx_reset $(SIM_SEED) 1 > $$log 2>&1 \
	  || { status=1; extra=1; echo "simulator reported an error"; }; \
	grep -E "^(pass|FAIL|  error|  instance|slave|master|instance)|ERROR|Error" $$log | head -n 60 || true; \
	awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' $$log || status=1; \
	exit $$status
