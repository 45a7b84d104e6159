# Color-flow ingest unit test

CF_INGEST_DIR := dv/cf/unit/ingest
CF_INGEST_BUILD := $(BUILD)/cf/ingest
CF_INGEST_RTL := rtl/cf/kdb_cf_pkg.sv rtl/cf/kdb_cf_ingest_buffers.sv rtl/cf/kdb_cf_ingest.sv
CF_INGEST_TB := $(CF_INGEST_DIR)/tb_kdb_cf_ingest.sv
CF_INGEST_SEEDS ?= 1 2 3
CF_INGEST_RANDOM_START_SEEDS ?= 1 2 3 4
CF_INGEST_ENSEMBLES ?= 40

UNIT_TESTS += test-cf-ingest

.PHONY: test-cf-ingest coverage-cf-ingest

# Run the directed cases and the random groups once per seed, then again
# from a random two-state start of the unit's flops, so that control state
# that is not reset shows up in the checks and assertions after reset
test-cf-ingest:
	@mkdir -p $(CF_INGEST_BUILD)
	@rm -f $(CF_INGEST_BUILD)/seed_*.log
	@status=0; extra=0; seeds=0; \
	for seed in $(CF_INGEST_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(CF_INGEST_BUILD)/seed_$$seed.log; \
	  echo "test-cf-ingest: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G RANDOM_ENSEMBLES=$(CF_INGEST_ENSEMBLES) \
	    $(CF_INGEST_RTL) $(CF_INGEST_TB) $(SIM_TOP) tb_kdb_cf_ingest $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|ERROR|watchdog)|ERROR" $$log | head -n 40 || true; \
	done; \
	for seed in $(CF_INGEST_RANDOM_START_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(CF_INGEST_BUILD)/seed_start_$$seed.log; \
	  echo "test-cf-ingest: simulator, random start $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) $(call SIM_RANDOM_INIT,$$seed,kdb_cf_ingest) -G SEED=$$seed \
	    -G RANDOM_ENSEMBLES=$(CF_INGEST_ENSEMBLES) \
	    $(CF_INGEST_RTL) $(CF_INGEST_TB) $(SIM_TOP) tb_kdb_cf_ingest $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "random start $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|ERROR|watchdog)|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(CF_INGEST_BUILD)/seed_*.log | awk -v extra=$$extra -v seeds=$$seeds \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != seeds) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-ingest
COVERAGE_DATA += $(CF_INGEST_BUILD)/coverage/ingest.dat

# Run the first seed under Verilator for line and branch coverage
coverage-cf-ingest:
	@mkdir -p $(CF_INGEST_BUILD)/coverage
	@rm -f $(CF_INGEST_BUILD)/coverage/*.log $(CF_INGEST_BUILD)/coverage/*.dat
	@status=0; extra=0; seed=$(firstword $(CF_INGEST_SEEDS)); \
	dir=$(CF_INGEST_BUILD)/coverage/model; log=$(CF_INGEST_BUILD)/coverage/run.log; \
	echo "coverage-cf-ingest: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_cf_ingest -GSEED=$$seed -GRANDOM_ENSEMBLES=$(CF_INGEST_ENSEMBLES) \
	    -Mdir $$dir $(CF_INGEST_RTL) $(CF_INGEST_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-ingest: running seed $$seed"; \
	  $$dir/Vtb_kdb_cf_ingest +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CF_INGEST_BUILD)/coverage/ingest.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|ERROR|watchdog)|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
