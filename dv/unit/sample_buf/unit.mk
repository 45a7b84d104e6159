# Sample buffer unit test

RTL_PKG ?= rtl/kdb_pkg.sv
SAMPLE_BUF_RTL := $(RTL_PKG) rtl/kdb_ram_sp.sv rtl/kdb_sample_buf.sv
SAMPLE_BUF_TB := dv/unit/sample_buf/kdb_sample_buf_env.sv dv/unit/sample_buf/tb_kdb_sample_buf.sv
SAMPLE_BUF_DIR := build/sample_buf
SAMPLE_BUF_SEED ?= 1

UNIT_TESTS += test-sample_buf

# A nonzero exit of the simulator, such as from an assertion in the design,
# counts as a failure even when every slot matched.
.PHONY: test-sample_buf
test-sample_buf:
	@mkdir -p $(SAMPLE_BUF_DIR)
	@echo "sample buffer: seed $(SAMPLE_BUF_SEED), log in $(SAMPLE_BUF_DIR)/sim.log"
	@{ $(SIM_SV) $(SIM_SV_FLAGS) $(SAMPLE_BUF_RTL) $(SAMPLE_BUF_TB) $(SIM_TOP) tb_kdb_sample_buf \
	    $(SIM_SEED) $(SAMPLE_BUF_SEED) +seed=$(SAMPLE_BUF_SEED); echo $$? > $(SAMPLE_BUF_DIR)/status; } \
	    2>&1 | tee $(SAMPLE_BUF_DIR)/sim.log
	@status=$$(cat $(SAMPLE_BUF_DIR)/status); \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(SAMPLE_BUF_DIR)/sim.log | tail -n 1); \
	passed=$${line%% passed*}; failed=$$(echo "$$line" | cut -d' ' -f3); \
	if [ -z "$$line" ]; then passed=0; failed=1; echo "sample buffer: no summary in the log"; fi; \
	if [ "$$status" != 0 ] && [ "$$failed" -eq 0 ]; then failed=1; \
	  echo "sample buffer: simulator exited with $$status"; \
	  grep -m 3 'ERROR: ' $(SAMPLE_BUF_DIR)/sim.log; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]

UNIT_COVERAGE += coverage-sample_buf
COVERAGE_DATA += $(SAMPLE_BUF_DIR)/coverage/sample_buf.dat

# Run the same testbench under Verilator for line and branch coverage
.PHONY: coverage-sample_buf
coverage-sample_buf:
	@mkdir -p $(SAMPLE_BUF_DIR)/coverage
	@rm -f $(SAMPLE_BUF_DIR)/coverage/run.log $(SAMPLE_BUF_DIR)/coverage/sample_buf.dat
	@echo "coverage-sample_buf: building under Verilator"
	@$(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 --top-module tb_kdb_sample_buf -Mdir $(SAMPLE_BUF_DIR)/coverage/obj \
	  $(SAMPLE_BUF_RTL) $(SAMPLE_BUF_TB) > $(SAMPLE_BUF_DIR)/coverage/build.log 2>&1 \
	  || { tail -n 20 $(SAMPLE_BUF_DIR)/coverage/build.log; echo "0 passed, 1 failed"; exit 1; }
	@echo "coverage-sample_buf: running, seed $(SAMPLE_BUF_SEED)"
	@$(SAMPLE_BUF_DIR)/coverage/obj/Vtb_kdb_sample_buf +seed=$(SAMPLE_BUF_SEED) \
	  +verilator+coverage+file+$(SAMPLE_BUF_DIR)/coverage/sample_buf.dat \
	  > $(SAMPLE_BUF_DIR)/coverage/run.log 2>&1; status=$$?; \
	grep -E "PASS|FAIL|ERROR|%Error" $(SAMPLE_BUF_DIR)/coverage/run.log | head -n 20; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(SAMPLE_BUF_DIR)/coverage/run.log | tail -n 1); \
	passed=$${line%% passed*}; failed=$$(echo "$$line" | cut -d' ' -f3); \
	if [ -z "$$line" ]; then passed=0; failed=1; echo "coverage-sample_buf: no summary in the log"; fi; \
	if [ "$$status" != 0 ] && [ "$$failed" -eq 0 ]; then failed=1; \
	  echo "coverage-sample_buf: run exited with $$status"; fi; \
	[ -s $(SAMPLE_BUF_DIR)/coverage/sample_buf.dat ] || { failed=$$((failed + 1)); \
	  echo "coverage-sample_buf: no coverage data"; }; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ]
