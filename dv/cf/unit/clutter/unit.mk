# Clutter filter unit test

CF_CLUTTER_DIR := dv/cf/unit/clutter
CF_CLUTTER_BUILD := $(BUILD)/cf/clutter
CF_CLUTTER_RTL := rtl/cf/kdb_cf_pkg.sv rtl/cf/kdb_cf_clutter_reader.sv rtl/cf/kdb_cf_clutter_lane.sv \
  rtl/cf/kdb_cf_clutter.sv
CF_CLUTTER_TB := $(CF_CLUTTER_DIR)/tb_kdb_cf_clutter.sv
# Each run is a seed and an output FIFO depth, the product's 64 and a small one
CF_CLUTTER_RUNS ?= 1:64 2:64 3:5
CF_CLUTTER_ENSEMBLES ?= 24

UNIT_TESTS += test-cf-clutter

.PHONY: test-cf-clutter coverage-cf-clutter

# Run the directed cases and the random ensembles once per run
test-cf-clutter:
	@mkdir -p $(CF_CLUTTER_BUILD)
	@rm -f $(CF_CLUTTER_BUILD)/seed_*.log
	@status=0; extra=0; runs=0; \
	for run in $(CF_CLUTTER_RUNS); do \
	  seed=$${run%%:*}; depth=$${run#*:}; runs=$$((runs + 1)); \
	  log=$(CF_CLUTTER_BUILD)/seed_$$seed.log; \
	  echo "test-cf-clutter: simulator, seed $$seed, $$depth credits"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G FIFO_DEPTH=$$depth -G RANDOM_ENSEMBLES=$(CF_CLUTTER_ENSEMBLES) \
	    $(CF_CLUTTER_RTL) $(CF_CLUTTER_TB) $(SIM_TOP) tb_kdb_cf_clutter $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|cycles|watchdog)|^  error|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(CF_CLUTTER_BUILD)/seed_*.log | awk -v extra=$$extra -v runs=$$runs \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != runs) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-clutter
COVERAGE_DATA += $(CF_CLUTTER_BUILD)/coverage/clutter.dat

# Run the first seed under Verilator for line and branch coverage
coverage-cf-clutter:
	@mkdir -p $(CF_CLUTTER_BUILD)/coverage
	@rm -f $(CF_CLUTTER_BUILD)/coverage/*.log $(CF_CLUTTER_BUILD)/coverage/*.dat
	@status=0; extra=0; run=$(firstword $(CF_CLUTTER_RUNS)); seed=$${run%%:*}; depth=$${run#*:}; \
	dir=$(CF_CLUTTER_BUILD)/coverage/model; log=$(CF_CLUTTER_BUILD)/coverage/run.log; \
	echo "coverage-cf-clutter: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_cf_clutter -GSEED=$$seed -GFIFO_DEPTH=$$depth \
	    -GRANDOM_ENSEMBLES=$(CF_CLUTTER_ENSEMBLES) \
	    -Mdir $$dir $(CF_CLUTTER_RTL) $(CF_CLUTTER_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-clutter: running seed $$seed"; \
	  $$dir/Vtb_kdb_cf_clutter +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CF_CLUTTER_BUILD)/coverage/clutter.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|cycles|watchdog)|^  error|ERROR|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
