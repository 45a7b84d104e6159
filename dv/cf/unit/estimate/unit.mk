# Estimator unit test

CF_EST_DIR := dv/cf/unit/estimate
CF_EST_BUILD := $(BUILD)/cf/estimate
CF_EST_RTL := rtl/cf/kdb_cf_pkg.sv rtl/cf/kdb_cf_delay.sv rtl/cf/kdb_cf_log2_rom.sv rtl/cf/kdb_cf_exp2_rom.sv \
	rtl/cf/kdb_cf_log2.sv rtl/cf/kdb_cf_exp2.sv rtl/cf/kdb_cf_cordic.sv rtl/cf/kdb_cf_estimate.sv
CF_EST_TB := $(CF_EST_DIR)/tb_kdb_cf_estimate.sv
CF_EST_SEEDS ?= 1 2
CF_EST_GATES ?= 4000

UNIT_TESTS += test-cf-estimate

.PHONY: test-cf-estimate coverage-cf-estimate

# Run the table sweeps and the estimator gates once per seed
test-cf-estimate:
	@mkdir -p $(CF_EST_BUILD)
	@rm -f $(CF_EST_BUILD)/seed_*.log
	@status=0; extra=0; seeds=0; \
	for seed in $(CF_EST_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(CF_EST_BUILD)/seed_$$seed.log; \
	  echo "test-cf-estimate: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G RANDOM_GATES=$(CF_EST_GATES) \
	    $(CF_EST_RTL) $(CF_EST_TB) $(SIM_TOP) tb_kdb_cf_estimate $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|velocity error|watchdog)|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(CF_EST_BUILD)/seed_*.log | awk -v extra=$$extra -v seeds=$$seeds \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != seeds) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-estimate
COVERAGE_DATA += $(CF_EST_BUILD)/coverage/estimate.dat

# Run the first seed under Verilator for line and branch coverage
coverage-cf-estimate:
	@mkdir -p $(CF_EST_BUILD)/coverage
	@rm -f $(CF_EST_BUILD)/coverage/*.log $(CF_EST_BUILD)/coverage/*.dat
	@status=0; extra=0; seed=$(firstword $(CF_EST_SEEDS)); \
	dir=$(CF_EST_BUILD)/coverage/model; log=$(CF_EST_BUILD)/coverage/run.log; \
	echo "coverage-cf-estimate: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_cf_estimate -GSEED=$$seed -GRANDOM_GATES=$(CF_EST_GATES) \
	    -Mdir $$dir $(CF_EST_RTL) $(CF_EST_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-estimate: running seed $$seed"; \
	  $$dir/Vtb_kdb_cf_estimate +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CF_EST_BUILD)/coverage/estimate.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|velocity error|watchdog)|ERROR|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
