# Color-flow register file unit test

CF_REGS_DIR := dv/cf/unit/regs
CF_REGS_BUILD := $(BUILD)/cf/regs
CF_REGS_RTL := rtl/cf/kdb_cf_pkg.sv rtl/cf/kdb_cf_regs.sv
CF_REGS_TB := $(CF_REGS_DIR)/tb_kdb_cf_regs.sv
CF_REGS_EXPECT := $(CF_REGS_BUILD)/regmap_expect.svh
CF_REGS_SEED ?= 1
CF_REGS_SEEDS ?= 1 2 3
CF_REGS_RANDOM_OPS ?= 4000

UNIT_TESTS += test-cf-regs

.PHONY: test-cf-regs coverage-cf-regs

# Write the expected register table from the register map
$(CF_REGS_EXPECT): $(CF_REGS_DIR)/regmap_expect.py sw/kdb_cf_regmap.py
	@mkdir -p $(CF_REGS_BUILD)
	python3 $(CF_REGS_DIR)/regmap_expect.py $@

# Run the testbench in the simulator, once per seed
test-cf-regs: $(CF_REGS_EXPECT)
	@rm -f $(CF_REGS_BUILD)/sim_*.log
	@status=0; extra=0; runs=0; \
	for seed in $(CF_REGS_SEEDS); do \
	  runs=$$((runs + 1)); log=$(CF_REGS_BUILD)/sim_$$seed.log; \
	  echo "test-cf-regs: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) +incdir+$(CF_REGS_BUILD) -G SEED=$$seed \
	    -G RANDOM_OPS=$(CF_REGS_RANDOM_OPS) $(CF_REGS_RTL) $(CF_REGS_TB) \
	    $(SIM_TOP) tb_kdb_cf_regs $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|  FAIL)|Error|ERROR|error:" $$log | head -n 60 || true; \
	done; \
	cat $(CF_REGS_BUILD)/sim_*.log | awk -v extra=$$extra -v runs=$$runs \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != runs) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' \
	  || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-regs
COVERAGE_DATA += $(CF_REGS_BUILD)/coverage/regs.dat

# Run the same testbench under Verilator for line and branch coverage
coverage-cf-regs: $(CF_REGS_EXPECT)
	@mkdir -p $(CF_REGS_BUILD)/coverage
	@rm -f $(CF_REGS_BUILD)/coverage/run.log $(CF_REGS_BUILD)/coverage/regs.dat
	@status=0; extra=0; dir=$(CF_REGS_BUILD)/coverage/model; \
	echo "coverage-cf-regs: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" \
	    -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module tb_kdb_cf_regs -GSEED=$(CF_REGS_SEED) \
	    -GRANDOM_OPS=$(CF_REGS_RANDOM_OPS) +incdir+$(CF_REGS_BUILD) -Mdir $$dir \
	    $(CF_REGS_RTL) $(CF_REGS_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-regs: running"; \
	  $$dir/Vtb_kdb_cf_regs +verilator+seed+$(CF_REGS_SEED) \
	    +verilator+coverage+file+$(CF_REGS_BUILD)/coverage/regs.dat > $(CF_REGS_BUILD)/coverage/run.log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL)|%Error" $(CF_REGS_BUILD)/coverage/run.log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' \
	  $(CF_REGS_BUILD)/coverage/run.log 2>/dev/null || status=1; \
	exit $$status
