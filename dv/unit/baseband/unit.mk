# Baseband unit test

RTL_PKG ?= rtl/kdb_pkg.sv

BASEBAND_BUILD := build/baseband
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

UNIT_TESTS += test-baseband
UNIT_COVERAGE += test-baseband-verilator

.PHONY: test-baseband test-baseband-verilator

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

# The same testbench under Verilator, which also gives line and branch coverage
test-baseband-verilator:
	@mkdir -p $(BASEBAND_BUILD)/verilator
	@echo "baseband: generating vectors from the reference model"
	@python3 dv/unit/baseband/gen_vectors.py --out $(BASEBAND_BUILD)/vec --seed $(BASEBAND_SEED)
	@$(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line \
		-j 2 --top-module tb_baseband -Mdir $(BASEBAND_BUILD)/verilator \
		$(BASEBAND_RTL) $(BASEBAND_TB) > $(BASEBAND_BUILD)/verilator/build.log 2>&1 \
		|| (cat $(BASEBAND_BUILD)/verilator/build.log; exit 1)
	@echo "baseband: running the testbench under Verilator"
	@cd $(BASEBAND_BUILD)/verilator && ./Vtb_baseband +vec=../vec +verilator+seed+$(BASEBAND_SEED)
