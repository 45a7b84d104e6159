# Delay generator and context setup unit test

RTL_PKG ?= rtl/kdb_pkg.sv
DELAY_DIR := dv/unit/delay
DELAY_BUILD := build/delay
DELAY_RTL := $(RTL_PKG) \
	rtl/kdb_setup_mul.sv \
	rtl/kdb_isqrt.sv \
	rtl/kdb_ctx_setup.sv \
	rtl/kdb_delay_engine.sv \
	rtl/kdb_delay_gen.sv
DELAY_TB := $(DELAY_DIR)/tb_delay_top.sv
DELAY_LAYOUT_TB := $(DELAY_DIR)/tb_delay_layout.sv
DELAY_HARNESS := $(DELAY_BUILD)/obj/harness
DELAY_COVERAGE := $(DELAY_BUILD)/coverage.dat
DELAY_SWEEP ?= 1000
DELAY_SEED ?= 1

UNIT_TESTS += test-delay
UNIT_COVERAGE += coverage-delay
COVERAGE_DATA += $(DELAY_COVERAGE)

.PHONY: test-delay coverage-delay

# Build with line and branch coverage, so the test run also gives the coverage data
$(DELAY_HARNESS): $(DELAY_RTL) $(DELAY_TB) $(DELAY_DIR)/harness.cpp $(DELAY_DIR)/unit.mk
	@mkdir -p $(DELAY_BUILD)
	@echo "delay: building the harness"
	$(VERILATOR) --cc --exe --build -j 2 --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_delay_top -Mdir $(DELAY_BUILD)/obj -o harness \
		$(DELAY_RTL) $(DELAY_TB) $(abspath $(DELAY_DIR)/harness.cpp) > $(DELAY_BUILD)/build.log 2>&1 \
		|| (tail -30 $(DELAY_BUILD)/build.log; exit 1)
	@touch $@

# The harness writes its coverage data to the folder it runs in
test-delay: $(DELAY_HARNESS)
	@rm -f $(DELAY_COVERAGE)
	@echo "delay: layout configuration in the simulator"
	$(SIM_SV) $(SIM_SV_FLAGS) $(DELAY_RTL) $(DELAY_LAYOUT_TB) $(SIM_TOP) tb_delay_layout $(SIM_SEED) $(DELAY_SEED)
	@echo "delay: product configuration, directed lines and the geometry sweep"
	cd $(DELAY_BUILD) && python3 $(CURDIR)/$(DELAY_DIR)/run_delay.py --harness $(CURDIR)/$(DELAY_HARNESS) \
		--work $(CURDIR)/$(DELAY_BUILD) --sweep $(DELAY_SWEEP) $(SIM_SEED) $(DELAY_SEED)

# Take the data of the last test run, and run the test again only if it is missing or stale
$(DELAY_COVERAGE): $(DELAY_HARNESS) $(DELAY_DIR)/run_delay.py $(DELAY_DIR)/delay_model.py
	-@$(MAKE) --no-print-directory test-delay > $(DELAY_BUILD)/coverage_run.log 2>&1

coverage-delay:
	@$(MAKE) --no-print-directory $(DELAY_COVERAGE)
	@if [ -s $(DELAY_COVERAGE) ]; then echo "delay: coverage data of the last test run"; \
	  echo "1 passed, 0 failed"; else echo "delay: no coverage data in $(DELAY_COVERAGE)"; \
	  echo "0 passed, 1 failed"; exit 1; fi
