# Top-level cocotb testbench

# Simulator recipe for cocotb, to be kept with the other tool commands
COCOTB_PYTHON ?= $(shell python3 -m cocotb_tools.config --python-bin)
COCOTB_LIBPYTHON ?= $(shell python3 -m cocotb_tools.config --libpython)
COCOTB_ENTRY ?= $(shell python3 -m cocotb_tools.config --pygpi-entry-point)
COCOTB_LIB_DIR ?= $(shell python3 -m cocotb_tools.config --lib-dir)
COCOTB_SHARE ?= $(shell python3 -m cocotb_tools.config --share)
VERILATOR_COCOTB_FLAGS ?= -cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --timescale 1ns/1ps --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
  $(COCOTB_SHARE)/lib/verilator/verilator.cpp
VERILATOR_COVERAGE ?= verilator_coverage

# Sources
ENV_DIR := dv/tb
ENV_BUILD := $(BUILD)/env
ENV_RTL := -F $(CURDIR)/rtl/kdb_slice.f
ENV_LAYOUT_RTL := -F $(CURDIR)/rtl/kdb_slice_layout.f
ENV_CHAIN_RTL := $(ENV_RTL) $(CURDIR)/$(ENV_DIR)/kdb_chain4.sv
ENV_PYTHONPATH := $(CURDIR)/dv/tb:$(CURDIR)/dv/model:$(CURDIR)/dv/scatter:$(CURDIR)/dv/ref
ENV_SEED ?= 1
ENV_TOP ?= kdb_slice_layout
ENV_TOP_RTL ?= $(ENV_LAYOUT_RTL)
ENV_TOP_MODULES ?= test_smoke,test_errors,test_reset,test_corners,test_back_to_back,test_limits,test_meetings,test_cover

# cocotb environment of one run: $(1) build folder, $(2) test modules, $(3) top
# Each run keeps its own echo cache, because runs in parallel would share a half-written file.
env_cocotb = cd $(1) && \
  COCOTB_TEST_MODULES=$(2) COCOTB_TOPLEVEL=$(3) COCOTB_RESULTS_FILE=results.xml \
  COCOTB_RANDOM_SEED=$(ENV_SEED) KDB_SEED=$(ENV_SEED) KDB_BUILD=$(CURDIR)/$(1) \
  PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' \
  PYTHONPATH=$(ENV_PYTHONPATH) PYTHONDONTWRITEBYTECODE=1

# One simulator run: $(1) name, $(2) test modules, $(3) top, $(4) sources
env_run = rm -rf $(ENV_BUILD)/$(1) && mkdir -p $(ENV_BUILD)/$(1) && \
  ( $(call env_cocotb,$(ENV_BUILD)/$(1),$(2),$(3)) \
    $(SIM_SV) $(SIM_SV_FLAGS) $(SIM_SV_COCOTB_FLAGS) $(4) \
    $(SIM_TOP) $(3) $(SIM_SEED) $(ENV_SEED) > sim.log 2>&1; echo $$? > sim.rc ) ; \
  tail -n 40 $(ENV_BUILD)/$(1)/sim.log ; \
  python3 $(ENV_DIR)/check_results.py --case $@ $(ENV_BUILD)/$(1)

# The same run under Verilator with ENV_VERILATOR=1, for the targets that pass no simulator option
ifeq ($(ENV_VERILATOR),1)
env_run = rm -rf $(ENV_BUILD)/$(1) && mkdir -p $(ENV_BUILD)/$(1) && \
  { $(VERILATOR) $(VERILATOR_COCOTB_FLAGS) -Mdir $(CURDIR)/$(ENV_BUILD)/$(1)/obj --top-module $(3) $(4) \
      > $(ENV_BUILD)/$(1)/build.log 2>&1 && \
    $(MAKE) -s -C $(ENV_BUILD)/$(1)/obj -j 2 -f Vtop.mk $(COVERAGE_OPT) > $(ENV_BUILD)/$(1)/make.log 2>&1 || \
    tail -n 30 $(ENV_BUILD)/$(1)/build.log $(ENV_BUILD)/$(1)/make.log ; } ; \
  [ ! -x $(ENV_BUILD)/$(1)/obj/Vtop ] || ( $(call env_cocotb,$(ENV_BUILD)/$(1),$(2),$(3)) \
    ./obj/Vtop > sim.log 2>&1; echo $$? > sim.rc ) ; \
  tail -n 40 $(ENV_BUILD)/$(1)/sim.log ; \
  python3 $(ENV_DIR)/check_results.py --case $@ $(ENV_BUILD)/$(1)
endif

UNIT_TESTS += test-ref test-top test-top-random
UNIT_COVERAGE += coverage-top
COVERAGE_DATA += $(ENV_BUILD)/cov/coverage.dat
COVER_POINTS += $(ENV_BUILD)/cov/cover.yml
LONG_TESTS += test-throughput test-chain test-top-product test-accuracy test-latency

.PHONY: test-top test-top-product test-top-random test-throughput test-accuracy test-latency \
  test-chain test-ref coverage-top

# The CI subset runs on the layout slice, the same modules run on the product
test-top:
	@$(call env_run,top,$(ENV_TOP_MODULES),$(ENV_TOP),$(ENV_TOP_RTL))

test-top-product:
	@$(call env_run,top_product,$(ENV_TOP_MODULES),kdb_slice,$(ENV_RTL))

# Start every register of the slice from a random value instead of X
# The reset synchronizer starts in reset. Its start value only sets how many
# edges the power-up window lasts, in which the units run from their start
# state and their assertions can fire.
test-top-random: export KDB_SYNC_START_IN_RESET := 1
test-top-random:
	@$(call env_run,top_random,test_smoke,$(ENV_TOP),$(call SIM_RANDOM_INIT,$(ENV_SEED),kdb_slice) $(ENV_TOP_RTL))

test-throughput:
	@$(call env_run,throughput,test_throughput,kdb_slice,$(ENV_RTL))

test-accuracy:
	@$(call env_run,accuracy,test_accuracy,kdb_slice,$(ENV_RTL))

test-latency:
	@$(call env_run,latency,test_latency,kdb_slice,$(ENV_RTL))

test-chain:
	@$(call env_run,chain,test_chain,kdb_chain4,$(ENV_CHAIN_RTL))

# Self-tests of the scatterer and the float reference, without RTL
test-ref:
	@mkdir -p $(ENV_BUILD)/ref
	@PYTHONPATH=$(ENV_PYTHONPATH) KDB_BUILD=$(CURDIR)/$(ENV_BUILD)/ref python3 dv/tb/selftest.py

# Line and branch coverage of the top-level tests
coverage-top:
	@rm -rf $(ENV_BUILD)/cov && mkdir -p $(ENV_BUILD)/cov
	@$(VERILATOR) $(VERILATOR_COCOTB_FLAGS) -Mdir $(CURDIR)/$(ENV_BUILD)/cov/obj --top-module $(ENV_TOP) \
	  $(ENV_TOP_RTL) > $(ENV_BUILD)/cov/build.log 2>&1 || (tail -n 30 $(ENV_BUILD)/cov/build.log; \
	  echo "0 passed, 1 failed"; exit 1)
	@$(MAKE) -s -C $(ENV_BUILD)/cov/obj -j 2 -f Vtop.mk $(COVERAGE_OPT) > $(ENV_BUILD)/cov/make.log 2>&1 || \
	  (tail -n 30 $(ENV_BUILD)/cov/make.log; echo "0 passed, 1 failed"; exit 1)
	@( $(call env_cocotb,$(ENV_BUILD)/cov,$(ENV_TOP_MODULES),$(ENV_TOP)) ./obj/Vtop > sim.log 2>&1 ; \
	  echo $$? > sim.rc ) ; tail -n 40 $(ENV_BUILD)/cov/sim.log ; \
	  $(VERILATOR_COVERAGE) --annotate $(ENV_BUILD)/cov/annotated --annotate-min 1 \
	  $(ENV_BUILD)/cov/coverage.dat | tail -n 3 ; \
	  python3 $(ENV_DIR)/check_results.py --case $@ $(ENV_BUILD)/cov coverage.dat cover.yml

# Reset of one slice alone, on a chain of four layout slices
ENV_CHAIN_LAYOUT_RTL := $(ENV_LAYOUT_RTL) $(CURDIR)/$(ENV_DIR)/kdb_chain4.sv \
  $(CURDIR)/$(ENV_DIR)/kdb_chain4_layout.sv
UNIT_TESTS += test-chain-reset

.PHONY: test-chain-reset
test-chain-reset:
	@export COCOTB_TEST_FILTER='chain_reset_(one_slice|between_edges|pulse_one_edge)$$'; \
	  $(call env_run,chain_reset,test_chain,kdb_chain4_layout,$(ENV_CHAIN_LAYOUT_RTL))

# Reset of the terminal between two edges and dual apodization, on the same chain
UNIT_TESTS += test-chain-layout

.PHONY: test-chain-layout
test-chain-layout:
	@export COCOTB_TEST_FILTER='chain_(reset_terminal_between_edges|dual_apodization)$$'; \
	  $(call env_run,chain_layout,test_chain,kdb_chain4_layout,$(ENV_CHAIN_LAYOUT_RTL))

# Longest line of full-scale DC through the baseband, on the layout slice
UNIT_TESTS += test-top-dc

.PHONY: test-top-dc
test-top-dc:
	@$(call env_run,top_dc,test_long_dc,$(ENV_TOP),$(ENV_TOP_RTL))

# Error budget of the convex accuracy line, from the model and the float reference
BUDGET_BUILD := $(BUILD)/budget
UNIT_TESTS += accuracy-budget

.PHONY: accuracy-budget
accuracy-budget:
	@mkdir -p $(BUDGET_BUILD)
	@PYTHONPATH=$(ENV_PYTHONPATH) KDB_BUILD=$(CURDIR)/$(BUDGET_BUILD) \
	  PYTHONPYCACHEPREFIX=$(CURDIR)/$(BUDGET_BUILD)/pycache python3 dv/ref/kdb_error_budget.py

# Termination beats of dropped lines behind a short last group, on the product slice
UNIT_TESTS += test-terminations

.PHONY: test-terminations
test-terminations:
	@$(call env_run,terminations,test_terminations,kdb_slice,$(ENV_RTL))

# Dual-apodization groups of a layout slice at each chain position
UNIT_TESTS += test-dual-apodization

.PHONY: test-dual-apodization
test-dual-apodization:
	@$(call env_run,dual_apodization,test_dual_apodization,$(ENV_TOP),$(ENV_TOP_RTL))
