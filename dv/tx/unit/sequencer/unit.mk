# Transmit sequencer unit test

TX_SEQ_DIR := dv/tx/unit/sequencer
TX_SEQ_BUILD := $(BUILD)/tx/sequencer
TX_SEQ_RTL := rtl/tx/kdb_tx_pkg.sv rtl/tx/kdb_tx_sequencer.sv
TX_SEQ_TB := $(TX_SEQ_DIR)/tb_kdb_tx_sequencer.sv
TX_SEQ_SEED ?= 1
TX_SEQ_SEEDS ?= 1 2 3

UNIT_TESTS += test-tx-sequencer

# Run the lone master, the slave's words and a wired pair in the simulator, once per seed
.PHONY: test-tx-sequencer
test-tx-sequencer:
	@mkdir -p $(TX_SEQ_BUILD)
	@rm -f $(TX_SEQ_BUILD)/sim_*.log
	@status=0; extra=0; \
	for seed in $(TX_SEQ_SEEDS); do \
	  log=$(TX_SEQ_BUILD)/sim_$$seed.log; \
	  echo "test-tx-sequencer: simulating, seed $$seed, log in $$log"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed $(TX_SEQ_RTL) $(TX_SEQ_TB) \
	    $(SIM_TOP) tb_kdb_tx_sequencer $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL) |^(walk|stop|pair)|^  error|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(TX_SEQ_BUILD)/sim_*.log | awk -v extra=$$extra -v runs=$(words $(TX_SEQ_SEEDS)) \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != runs) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-tx-sequencer
COVERAGE_DATA += $(TX_SEQ_BUILD)/coverage/sequencer.dat

# Run the same testbench under Verilator for line coverage
.PHONY: coverage-tx-sequencer
coverage-tx-sequencer:
	@mkdir -p $(TX_SEQ_BUILD)/coverage
	@rm -f $(TX_SEQ_BUILD)/coverage/sequencer.dat
	@echo "coverage-tx-sequencer: building under Verilator"
	@$(VERILATOR) --binary --timing --timescale 1ns/1ps --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint \
	  -Wno-style -j 2 --top-module tb_kdb_tx_sequencer -GSEED=$(TX_SEQ_SEED) -Mdir $(TX_SEQ_BUILD)/coverage/obj \
	  $(TX_SEQ_RTL) $(TX_SEQ_TB) > $(TX_SEQ_BUILD)/coverage/build.log 2>&1 \
	  || { tail -n 20 $(TX_SEQ_BUILD)/coverage/build.log; echo "0 passed, 1 failed"; exit 1; }
	@echo "coverage-tx-sequencer: running"
	@status=0; \
	$(TX_SEQ_BUILD)/coverage/obj/Vtb_kdb_tx_sequencer +verilator+seed+$(TX_SEQ_SEED) \
	  +verilator+coverage+file+$(TX_SEQ_BUILD)/coverage/sequencer.dat > $(TX_SEQ_BUILD)/coverage/run.log 2>&1 || status=1; \
	grep -E "^(pass|FAIL) |%Error" $(TX_SEQ_BUILD)/coverage/run.log | head -n 30 || true; \
	awk -v status=$$status '/^[0-9]+ passed, [0-9]+ failed$$/ {p = $$1; f = $$3; n++} \
	  END {if (n != 1) {p += 0; f += 1}; if (status != 0 && f == 0) f = 1; print p " passed, " f " failed"; exit (f != 0)}' \
	  $(TX_SEQ_BUILD)/coverage/run.log
