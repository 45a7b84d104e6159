# Autocorrelation unit test

CF_AUTOCORR_DIR := dv/cf/unit/autocorr
CF_AUTOCORR_BUILD := $(BUILD)/cf/autocorr
CF_AUTOCORR_RTL := rtl/cf/kdb_cf_pkg.sv rtl/kdb_split_mul.sv rtl/cf/kdb_cf_autocorr_window.sv \
  rtl/cf/kdb_cf_autocorr.sv
CF_AUTOCORR_TB := $(CF_AUTOCORR_DIR)/tb_kdb_cf_autocorr.sv
CF_AUTOCORR_SEEDS ?= 1 2 3
CF_AUTOCORR_LINES ?= 60

UNIT_TESTS += test-cf-autocorr

.PHONY: test-cf-autocorr coverage-cf-autocorr

# Run the directed cases and the random lines once per seed
test-cf-autocorr:
	@mkdir -p $(CF_AUTOCORR_BUILD)
	@rm -f $(CF_AUTOCORR_BUILD)/seed_*.log
	@status=0; extra=0; seeds=0; \
	for seed in $(CF_AUTOCORR_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(CF_AUTOCORR_BUILD)/seed_$$seed.log; \
	  echo "test-cf-autocorr: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G RANDOM_LINES=$(CF_AUTOCORR_LINES) \
	    $(CF_AUTOCORR_RTL) $(CF_AUTOCORR_TB) $(SIM_TOP) tb_kdb_cf_autocorr $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|cycles|watchdog)|^  error|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(CF_AUTOCORR_BUILD)/seed_*.log | awk -v extra=$$extra -v seeds=$$seeds \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != seeds) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-autocorr
COVERAGE_DATA += $(CF_AUTOCORR_BUILD)/coverage/autocorr.dat

# Run the first seed under Verilator for line and branch coverage
coverage-cf-autocorr:
	@mkdir -p $(CF_AUTOCORR_BUILD)/coverage
	@rm -f $(CF_AUTOCORR_BUILD)/coverage/*.log $(CF_AUTOCORR_BUILD)/coverage/*.dat
	@status=0; extra=0; seed=$(firstword $(CF_AUTOCORR_SEEDS)); \
	dir=$(CF_AUTOCORR_BUILD)/coverage/model; log=$(CF_AUTOCORR_BUILD)/coverage/run.log; \
	echo "coverage-cf-autocorr: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_cf_autocorr -GSEED=$$seed -GRANDOM_LINES=$(CF_AUTOCORR_LINES) \
	    -Mdir $$dir $(CF_AUTOCORR_RTL) $(CF_AUTOCORR_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-autocorr: running seed $$seed"; \
	  $$dir/Vtb_kdb_cf_autocorr +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CF_AUTOCORR_BUILD)/coverage/autocorr.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|cycles|watchdog)|^  error|ERROR|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
