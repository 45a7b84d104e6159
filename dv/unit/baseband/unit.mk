# Baseband unit test

RTL_PKG ?= rtl/kdb_pkg.sv

BASEBAND_BUILD := $(BUILD)/baseband
BASEBAND_RTL := $(RTL_PKG) \
	rtl/kdb_ram_sp.sv \
	rtl/kdb_sine_rom.sv \
	rtl/kdb_nco_mixer.sv \
	rtl/kdb_cic.sv \
	rtl/kdb_fir.sv \
	rtl/kdb_out_fifo.sv \
	rtl/kdb_baseband.sv
BASEBAND_TB := dv/unit/baseband/tb_baseband.sv
BASEBAND_SEED ?= 1

BASEBAND_VERILATOR := $(BASEBAND_BUILD)/verilator
BASEBAND_MODEL := $(BASEBAND_VERILATOR)/Vtb_baseband
BASEBAND_COVERAGE := $(BASEBAND_VERILATOR)/coverage.dat

UNIT_TESTS += test-baseband test-baseband-verilator
UNIT_COVERAGE += coverage-baseband
COVERAGE_DATA += $(BASEBAND_COVERAGE)

.PHONY: test-baseband test-baseband-verilator coverage-baseband

test-baseband:
	@mkdir -p $(BASEBAND_BUILD)
	@echo "baseband: checking the committed sine table against its generator"
	@python3 sw/gen_sine.py -o $(BASEBAND_BUILD)/kdb_sine_rom.sv
	@cmp $(BASEBAND_BUILD)/kdb_sine_rom.sv rtl/kdb_sine_rom.sv
	@echo "baseband: generating vectors from the reference model"
	@python3 dv/unit/baseband/gen_vectors.py --out $(BASEBAND_BUILD)/vec --seed $(BASEBAND_SEED)
	@echo "baseband: running the testbench in the simulator"
	@$(SIM_SV) $(SIM_SV_FLAGS) $(BASEBAND_RTL) $(BASEBAND_TB) $(SIM_TOP) tb_baseband $(SIM_SEED) $(BASEBAND_SEED) \
		+vec=$(BASEBAND_BUILD)/vec > $(BASEBAND_BUILD)/sim.log 2>&1; \
		status=$$?; cat $(BASEBAND_BUILD)/sim.log; exit $$status

# The same testbench under Verilator, built with line and branch coverage
$(BASEBAND_MODEL): $(BASEBAND_RTL) $(BASEBAND_TB) dv/unit/baseband/unit.mk
	@mkdir -p $(BASEBAND_VERILATOR)
	@echo "baseband: building under Verilator"
	@$(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" \
		-j 2 --top-module tb_baseband -Mdir $(BASEBAND_VERILATOR) \
		$(BASEBAND_RTL) $(BASEBAND_TB) > $(BASEBAND_VERILATOR)/build.log 2>&1 \
		|| (cat $(BASEBAND_VERILATOR)/build.log; exit 1)
	@touch $@

# Keep its own vectors, because it runs beside the simulator's test
test-baseband-verilator: $(BASEBAND_MODEL)
	@rm -f $(BASEBAND_COVERAGE)
	@echo "baseband: generating vectors from the reference model"
	@python3 dv/unit/baseband/gen_vectors.py --out $(BASEBAND_VERILATOR)/vec --seed $(BASEBAND_SEED)
	@echo "baseband: running the testbench under Verilator"
	@cd $(BASEBAND_VERILATOR) && ./Vtb_baseband +vec=vec +verilator+seed+$(BASEBAND_SEED)

# Take the data of the last test run, and run the test again only if it is missing or stale
$(BASEBAND_COVERAGE): $(BASEBAND_MODEL) dv/unit/baseband/gen_vectors.py dv/unit/baseband/bb_model.py
	-@$(MAKE) --no-print-directory test-baseband-verilator > $(BASEBAND_VERILATOR)/coverage_run.log 2>&1

coverage-baseband:
	@$(MAKE) --no-print-directory $(BASEBAND_COVERAGE)
	@if [ -s $(BASEBAND_COVERAGE) ]; then echo "baseband: coverage data of the last test run"; \
	  echo "1 passed, 0 failed"; else echo "baseband: no coverage data in $(BASEBAND_COVERAGE)"; \
	  echo "0 passed, 1 failed"; exit 1; fi
