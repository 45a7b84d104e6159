# Fire unit test

TX_FIRE_DIR := dv/tx/unit/fire
TX_FIRE_BUILD := $(BUILD)/tx/fire
TX_FIRE_RTL := rtl/tx/kdb_tx_pkg.sv rtl/tx/kdb_tx_fire_channel.sv rtl/tx/kdb_tx_fire.sv
TX_FIRE_TB := $(TX_FIRE_DIR)/tb_kdb_tx_fire.sv
TX_FIRE_SEEDS ?= 1 2 3
TX_FIRE_EVENTS ?= 24

UNIT_TESTS += test-tx-fire

.PHONY: test-tx-fire coverage-tx-fire

# Run the directed groups and the random events once per seed
test-tx-fire:
	@mkdir -p $(TX_FIRE_BUILD)
	@rm -f $(TX_FIRE_BUILD)/seed_*.log
	@status=0; extra=0; seeds=0; \
	for seed in $(TX_FIRE_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(TX_FIRE_BUILD)/seed_$$seed.log; \
	  echo "test-tx-fire: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G RANDOM_EVENTS=$(TX_FIRE_EVENTS) \
	    $(TX_FIRE_RTL) $(TX_FIRE_TB) $(SIM_TOP) tb_kdb_tx_fire $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|cycle|watchdog)|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(TX_FIRE_BUILD)/seed_*.log | awk -v extra=$$extra -v seeds=$$seeds \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != seeds) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-tx-fire
COVERAGE_DATA += $(TX_FIRE_BUILD)/coverage/fire.dat

# Run the first seed under Verilator for line and branch coverage
coverage-tx-fire:
	@mkdir -p $(TX_FIRE_BUILD)/coverage
	@rm -f $(TX_FIRE_BUILD)/coverage/*.log $(TX_FIRE_BUILD)/coverage/*.dat
	@status=0; extra=0; seed=$(firstword $(TX_FIRE_SEEDS)); \
	dir=$(TX_FIRE_BUILD)/coverage/model; log=$(TX_FIRE_BUILD)/coverage/run.log; \
	echo "coverage-tx-fire: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_tx_fire -GSEED=$$seed -GRANDOM_EVENTS=$(TX_FIRE_EVENTS) \
	    -Mdir $$dir $(TX_FIRE_RTL) $(TX_FIRE_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-tx-fire: running seed $$seed"; \
	  $$dir/Vtb_kdb_tx_fire +verilator+seed+$$seed \
	    +verilator+coverage+file+$(TX_FIRE_BUILD)/coverage/fire.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|cycle|watchdog)|ERROR|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
