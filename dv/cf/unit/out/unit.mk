# Output unit test

CF_OUT_DIR := dv/cf/unit/out
CF_OUT_BUILD := $(BUILD)/cf/out
CF_OUT_RTL := rtl/cf/kdb_cf_pkg.sv rtl/cf/kdb_cf_out.sv
CF_OUT_TB := $(CF_OUT_DIR)/tb_kdb_cf_out.sv
CF_OUT_SEEDS ?= 1 2 3
CF_OUT_CYCLES ?= 20000

UNIT_TESTS += test-cf-out

.PHONY: test-cf-out coverage-cf-out

# Run the readiness phases and the reset once per seed
test-cf-out:
	@mkdir -p $(CF_OUT_BUILD)
	@rm -f $(CF_OUT_BUILD)/seed_*.log
	@status=0; extra=0; seeds=0; \
	for seed in $(CF_OUT_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(CF_OUT_BUILD)/seed_$$seed.log; \
	  echo "test-cf-out: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G CYCLES=$(CF_OUT_CYCLES) \
	    $(CF_OUT_RTL) $(CF_OUT_TB) $(SIM_TOP) tb_kdb_cf_out $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|watchdog)|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(CF_OUT_BUILD)/seed_*.log | awk -v extra=$$extra -v seeds=$$seeds \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != seeds) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-out
COVERAGE_DATA += $(CF_OUT_BUILD)/coverage/out.dat

# Run the first seed under Verilator for line and branch coverage
coverage-cf-out:
	@mkdir -p $(CF_OUT_BUILD)/coverage
	@rm -f $(CF_OUT_BUILD)/coverage/*.log $(CF_OUT_BUILD)/coverage/*.dat
	@status=0; extra=0; seed=$(firstword $(CF_OUT_SEEDS)); \
	dir=$(CF_OUT_BUILD)/coverage/model; log=$(CF_OUT_BUILD)/coverage/run.log; \
	echo "coverage-cf-out: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_cf_out -GSEED=$$seed -GCYCLES=$(CF_OUT_CYCLES) \
	    -Mdir $$dir $(CF_OUT_RTL) $(CF_OUT_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-out: running seed $$seed"; \
	  $$dir/Vtb_kdb_cf_out +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CF_OUT_BUILD)/coverage/out.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|watchdog)|ERROR|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
