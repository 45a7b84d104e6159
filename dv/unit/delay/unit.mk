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
DELAY_SWEEP ?= 1000
DELAY_SEED ?= 1

UNIT_TESTS += test-delay

.PHONY: test-delay

$(DELAY_HARNESS): $(DELAY_RTL) $(DELAY_TB) $(DELAY_DIR)/harness.cpp
	@mkdir -p $(DELAY_BUILD)
	@echo "delay: building the harness"
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_delay_top -Mdir $(DELAY_BUILD)/obj -o harness \
		$(DELAY_RTL) $(DELAY_TB) $(abspath $(DELAY_DIR)/harness.cpp) > $(DELAY_BUILD)/build.log 2>&1 \
		|| (tail -30 $(DELAY_BUILD)/build.log; exit 1)

test-delay: $(DELAY_HARNESS)
	@echo "delay: layout configuration in the simulator"
	$(SIM_SV) $(SIM_SV_FLAGS) $(DELAY_RTL) $(DELAY_LAYOUT_TB) $(SIM_TOP) tb_delay_layout $(SIM_SEED) $(DELAY_SEED)
	@echo "delay: product configuration, directed lines and the geometry sweep"
	python3 $(DELAY_DIR)/run_delay.py --harness $(DELAY_HARNESS) --work $(DELAY_BUILD) \
		--sweep $(DELAY_SWEEP) $(SIM_SEED) $(DELAY_SEED)
