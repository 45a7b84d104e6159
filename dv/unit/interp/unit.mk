# Interpolation and apodization unit test

RTL_PKG ?= rtl/kdb_pkg.sv
INTERP_RTL := $(RTL_PKG) rtl/kdb_lagrange_rom.sv rtl/kdb_interp_apod.sv
INTERP_TB := dv/unit/interp/tb_kdb_interp_apod.sv
INTERP_DIR := build/interp
INTERP_SEED ?= 1

UNIT_TESTS += test-interp

# Two checks: the committed Lagrange table matches its generator, and the
# testbench passes with the simulator exiting cleanly.
.PHONY: test-interp
test-interp:
	@mkdir -p $(INTERP_DIR)
	@echo "interpolation: regenerating the Lagrange table"
	@python3 sw/gen_lagrange.py --out $(INTERP_DIR)/kdb_lagrange_rom.sv > $(INTERP_DIR)/gen.log 2>&1; \
	if cmp -s $(INTERP_DIR)/kdb_lagrange_rom.sv rtl/kdb_lagrange_rom.sv; then \
	  echo "PASS committed Lagrange table matches sw/gen_lagrange.py"; echo 0 > $(INTERP_DIR)/gen_status; \
	else echo "FAIL committed Lagrange table differs from sw/gen_lagrange.py"; cat $(INTERP_DIR)/gen.log; \
	  echo 1 > $(INTERP_DIR)/gen_status; fi
	@echo "interpolation: seed $(INTERP_SEED), log in $(INTERP_DIR)/sim.log"
	@{ $(SIM_SV) $(SIM_SV_FLAGS) $(INTERP_RTL) $(INTERP_TB) $(SIM_TOP) tb_kdb_interp_apod \
	    $(SIM_SEED) $(INTERP_SEED) +seed=$(INTERP_SEED); echo $$? > $(INTERP_DIR)/status; } \
	    2>&1 | tee $(INTERP_DIR)/sim.log
	@status=$$(cat $(INTERP_DIR)/status); gen=$$(cat $(INTERP_DIR)/gen_status); \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(INTERP_DIR)/sim.log | tail -n 1); \
	passed=$${line%% passed*}; failed=$$(echo "$$line" | cut -d' ' -f3); \
	if [ -z "$$line" ]; then passed=0; failed=1; echo "interpolation: no summary in the log"; fi; \
	if [ "$$status" != 0 ] && [ "$$failed" -eq 0 ]; then failed=1; \
	  echo "interpolation: simulator exited with $$status"; fi; \
	if [ "$$gen" = 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]

UNIT_COVERAGE += coverage-interp
COVERAGE_DATA += $(INTERP_DIR)/coverage/interp.dat

# Run the same testbench under Verilator for line and branch coverage
.PHONY: coverage-interp
coverage-interp:
	@mkdir -p $(INTERP_DIR)/coverage
	@rm -f $(INTERP_DIR)/coverage/run.log $(INTERP_DIR)/coverage/interp.dat
	@echo "coverage-interp: building under Verilator"
	@$(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 --top-module tb_kdb_interp_apod -Mdir $(INTERP_DIR)/coverage/obj \
	  $(INTERP_RTL) $(INTERP_TB) > $(INTERP_DIR)/coverage/build.log 2>&1 \
	  || { tail -n 20 $(INTERP_DIR)/coverage/build.log; echo "0 passed, 1 failed"; exit 1; }
	@echo "coverage-interp: running, seed $(INTERP_SEED)"
	@$(INTERP_DIR)/coverage/obj/Vtb_kdb_interp_apod +seed=$(INTERP_SEED) \
	  +verilator+coverage+file+$(INTERP_DIR)/coverage/interp.dat \
	  > $(INTERP_DIR)/coverage/run.log 2>&1; status=$$?; \
	grep -E "PASS|FAIL|ERROR|%Error" $(INTERP_DIR)/coverage/run.log | head -n 20; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(INTERP_DIR)/coverage/run.log | tail -n 1); \
	passed=$${line%% passed*}; failed=$$(echo "$$line" | cut -d' ' -f3); \
	if [ -z "$$line" ]; then passed=0; failed=1; echo "coverage-interp: no summary in the log"; fi; \
	if [ "$$status" != 0 ] && [ "$$failed" -eq 0 ]; then failed=1; \
	  echo "coverage-interp: run exited with $$status"; fi; \
	[ -s $(INTERP_DIR)/coverage/interp.dat ] || { failed=$$((failed + 1)); \
	  echo "coverage-interp: no coverage data"; }; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]
