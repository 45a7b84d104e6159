# Color-flow ensemble memory unit test

CF_ENS_MEM_DIR := dv/cf/unit/ens_mem
CF_ENS_MEM_BUILD := $(BUILD)/cf/ens_mem
CF_ENS_MEM_RTL := rtl/cf/kdb_cf_pkg.sv rtl/kdb_ram_sp.sv rtl/cf/kdb_cf_ens_mem.sv
CF_ENS_MEM_TB := $(CF_ENS_MEM_DIR)/tb_kdb_cf_ens_mem.sv
CF_ENS_MEM_SEEDS ?= 1 2
CF_ENS_MEM_CYCLES ?= 60000

UNIT_TESTS += test-cf-ens_mem

.PHONY: test-cf-ens_mem coverage-cf-ens_mem

# Run the fills, the random traffic and the reset once per seed
test-cf-ens_mem:
	@mkdir -p $(CF_ENS_MEM_BUILD)
	@rm -f $(CF_ENS_MEM_BUILD)/seed_*.log
	@status=0; extra=0; seeds=0; \
	for seed in $(CF_ENS_MEM_SEEDS); do \
	  seeds=$$((seeds + 1)); log=$(CF_ENS_MEM_BUILD)/seed_$$seed.log; \
	  echo "test-cf-ens_mem: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$$seed -G CYCLES=$(CF_ENS_MEM_CYCLES) \
	    $(CF_ENS_MEM_RTL) $(CF_ENS_MEM_TB) $(SIM_TOP) tb_kdb_cf_ens_mem $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|ERROR|watchdog)|ERROR" $$log | head -n 40 || true; \
	done; \
	cat $(CF_ENS_MEM_BUILD)/seed_*.log | awk -v extra=$$extra -v seeds=$$seeds \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != seeds) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-ens_mem
COVERAGE_DATA += $(CF_ENS_MEM_BUILD)/coverage/ens_mem.dat

# Run the first seed under Verilator for line and branch coverage
coverage-cf-ens_mem:
	@mkdir -p $(CF_ENS_MEM_BUILD)/coverage
	@rm -f $(CF_ENS_MEM_BUILD)/coverage/*.log $(CF_ENS_MEM_BUILD)/coverage/*.dat
	@status=0; extra=0; seed=$(firstword $(CF_ENS_MEM_SEEDS)); \
	dir=$(CF_ENS_MEM_BUILD)/coverage/model; log=$(CF_ENS_MEM_BUILD)/coverage/run.log; \
	echo "coverage-cf-ens_mem: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line --timescale 1ns/1ps \
	    -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_kdb_cf_ens_mem -GSEED=$$seed -GCYCLES=$(CF_ENS_MEM_CYCLES) \
	    -Mdir $$dir $(CF_ENS_MEM_RTL) $(CF_ENS_MEM_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-ens_mem: running seed $$seed"; \
	  $$dir/Vtb_kdb_cf_ens_mem +verilator+seed+$$seed \
	    +verilator+coverage+file+$(CF_ENS_MEM_BUILD)/coverage/ens_mem.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|ERROR|watchdog)|%Error" $$log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	cat $$log 2>/dev/null | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
