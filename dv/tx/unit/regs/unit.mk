# Register file unit test

TX_REGS_DIR := dv/tx/unit/regs
TX_REGS_BUILD := $(BUILD)/tx/regs
TX_REGS_RTL := rtl/tx/kdb_tx_pkg.sv rtl/tx/kdb_tx_tables.sv rtl/tx/kdb_tx_regs.sv
TX_REGS_TB := $(TX_REGS_DIR)/tb_kdb_tx_regs.sv
TX_REGS_EXPECT := $(TX_REGS_BUILD)/regmap_expect.svh
TX_REGS_SEED ?= 1
TX_REGS_SEEDS ?= 1 2 3
TX_REGS_WAVE_WRITES ?= 10000

UNIT_TESTS += test-tx-regs

.PHONY: test-tx-regs coverage-tx-regs

# Write the expected register table from the register map
$(TX_REGS_EXPECT): $(TX_REGS_DIR)/regmap_expect.py sw/kdb_tx_regmap.py
	@mkdir -p $(TX_REGS_BUILD)
	python3 $(TX_REGS_DIR)/regmap_expect.py $@

# Run the testbench in the simulator, once per seed
test-tx-regs: $(TX_REGS_EXPECT)
	@rm -f $(TX_REGS_BUILD)/sim_*.log
	@status=0; extra=0; runs=0; \
	for seed in $(TX_REGS_SEEDS); do \
	  runs=$$((runs + 1)); log=$(TX_REGS_BUILD)/sim_$$seed.log; \
	  echo "test-tx-regs: simulator, seed $$seed"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) +incdir+$(TX_REGS_BUILD) -G SEED=$$seed \
	    -G WAVE_WRITES=$(TX_REGS_WAVE_WRITES) $(TX_REGS_RTL) $(TX_REGS_TB) \
	    $(SIM_TOP) tb_kdb_tx_regs $(SIM_SEED) $$seed > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "seed $$seed: simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|  FAIL)|Error|ERROR|error:" $$log | head -n 60 || true; \
	done; \
	cat $(TX_REGS_BUILD)/sim_*.log | awk -v extra=$$extra -v runs=$$runs \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != runs) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' \
	  || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-tx-regs
COVERAGE_DATA += $(TX_REGS_BUILD)/coverage/regs.dat

# Run the same testbench under Verilator for line and branch coverage
coverage-tx-regs: $(TX_REGS_EXPECT)
	@mkdir -p $(TX_REGS_BUILD)/coverage
	@rm -f $(TX_REGS_BUILD)/coverage/run.log $(TX_REGS_BUILD)/coverage/regs.dat
	@status=0; extra=0; dir=$(TX_REGS_BUILD)/coverage/model; \
	echo "coverage-tx-regs: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" \
	    -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module tb_kdb_tx_regs -GSEED=$(TX_REGS_SEED) \
	    -GWAVE_WRITES=$(TX_REGS_WAVE_WRITES) +incdir+$(TX_REGS_BUILD) -Mdir $$dir \
	    $(TX_REGS_RTL) $(TX_REGS_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-tx-regs: running"; \
	  $$dir/Vtb_kdb_tx_regs +verilator+seed+$(TX_REGS_SEED) \
	    +verilator+coverage+file+$(TX_REGS_BUILD)/coverage/regs.dat > $(TX_REGS_BUILD)/coverage/run.log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL)|%Error" $(TX_REGS_BUILD)/coverage/run.log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' \
	  $(TX_REGS_BUILD)/coverage/run.log 2>/dev/null || status=1; \
	exit $$status
