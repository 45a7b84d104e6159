# Color-flow processor model and top-level tests

CF_BUILD := $(BUILD)/cf
CF_TB_DIR := dv/cf/tb
CF_MODEL_DIR := dv/cf/model
CF_RTL_LIST ?= $(CURDIR)/rtl/cf/kdb_cf.f
CF_RTL := -F $(CF_RTL_LIST)
CF_TOP := kdb_cf
CF_PYTHONPATH := $(CURDIR)/$(CF_TB_DIR):$(CURDIR)/$(CF_MODEL_DIR):$(CURDIR)/sw
CF_SEED ?= 1
CF_ENSEMBLES ?= 1000
CF_TOP_MODULES ?= test_cf_exact,test_cf_estimate_rtl,test_cf_timing
CF_ERROR_MODULES ?= test_cf_errors
CF_RESET_MODULES ?= test_cf_reset
CF_THROUGHPUT_MODULES ?= test_cf_throughput
PYTHON ?= python3

# Simulator recipe for cocotb, as for the transmit sequencer
COCOTB_PYTHON ?= $(shell python3 -m cocotb_tools.config --python-bin)
COCOTB_LIBPYTHON ?= $(shell python3 -m cocotb_tools.config --libpython)
COCOTB_ENTRY ?= $(shell python3 -m cocotb_tools.config --pygpi-entry-point)
COCOTB_LIB_DIR ?= $(shell python3 -m cocotb_tools.config --lib-dir)
COCOTB_SHARE ?= $(shell python3 -m cocotb_tools.config --share)

# cocotb environment of one run: $(1) build folder, $(2) test modules
cf_cocotb = cd $(1) && \
  COCOTB_TEST_MODULES=$(2) COCOTB_TOPLEVEL=$(CF_TOP) COCOTB_RESULTS_FILE=results.xml \
  COCOTB_RANDOM_SEED=$(CF_SEED) KDB_SEED=$(CF_SEED) KDB_BUILD=$(CURDIR)/$(1) \
  PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' \
  PYTHONPATH=$(CF_PYTHONPATH) PYTHONDONTWRITEBYTECODE=1

# One simulator run: $(1) name, $(2) test modules, $(3) extra environment
cf_run = rm -rf $(CF_BUILD)/$(1) && mkdir -p $(CF_BUILD)/$(1) && \
  ( $(call cf_cocotb,$(CF_BUILD)/$(1),$(2)) $(3) \
    $(SIM_SV) $(SIM_SV_FLAGS) $(SIM_SV_COCOTB_FLAGS) $(CF_RTL) \
    $(SIM_TOP) $(CF_TOP) $(SIM_SEED) $(CF_SEED) > sim.log 2>&1; echo $$? > sim.rc ) ; \
  grep -E " cf: " $(CF_BUILD)/$(1)/sim.log | sed -e 's/^.* cf: /  /' | tail -n 80 ; \
  grep -E "\*\* (test_|TESTS)" $(CF_BUILD)/$(1)/sim.log | head -n 30 ; \
  python3 dv/tb/check_results.py --case $@ $(CF_BUILD)/$(1)

# One pytest run: $(1) name, $(2) folder, $(3) extra environment
cf_pytest = mkdir -p $(CF_BUILD)/$(1) && \
  ( $(3) PYTHONPATH=$(CF_PYTHONPATH) PYTHONPYCACHEPREFIX=$(CF_BUILD)/$(1)/pycache $(PYTHON) -m pytest \
    -p no:cacheprovider -q -s $(2) --junitxml=$(CF_BUILD)/$(1)/results.xml \
    > $(CF_BUILD)/$(1)/pytest.log 2>&1; echo $$? > $(CF_BUILD)/$(1)/sim.rc ) ; \
  grep -E "ensembles|worst|misses|  miss " $(CF_BUILD)/$(1)/pytest.log | head -n 60 ; \
  tail -n 5 $(CF_BUILD)/$(1)/pytest.log ; \
  python3 dv/tb/check_results.py --case $@ $(CF_BUILD)/$(1)

UNIT_TESTS += test-cf-model test-cf-accuracy

.PHONY: test-cf-model test-cf-accuracy

# Model, host call and slow-time simulator self-tests, without RTL
test-cf-model:
	@$(call cf_pytest,model,dv/cf/model/tests,)

# Estimate accuracy of the specified arithmetic over random ensembles, model only
test-cf-accuracy:
	@$(call cf_pytest,accuracy,dv/cf/model/accuracy,CF_ENSEMBLES=$(CF_ENSEMBLES) KDB_SEED=$(CF_SEED))

UNIT_TESTS += test-cf-top test-cf-errors test-cf-reset test-cf-throughput
UNIT_COVERAGE += coverage-cf-top
COVERAGE_DATA += $(CF_BUILD)/cov/coverage.dat
COVER_POINTS += $(CF_BUILD)/cov/cover.yml

.PHONY: test-cf-top test-cf-errors test-cf-reset test-cf-throughput coverage-cf-top

# Bit-exact settings, estimates of simulated flow, velocity scale and latency
test-cf-top:
	@$(call cf_run,top,$(CF_TOP_MODULES),)

# Error table, stopping, page release, discard and recovery
test-cf-errors:
	@$(call cf_run,errors,$(CF_ERROR_MODULES),)

# Reset alone, in traffic and the first cycle after it
test-cf-reset:
	@$(call cf_run,reset,$(CF_RESET_MODULES),)

# Four back-to-back ensembles at half and full rate
test-cf-throughput:
	@$(call cf_run,throughput,$(CF_THROUGHPUT_MODULES),)

# Line and branch coverage of every top-level test and the cover points, under Verilator.
# Every flop starts at 0, so the reset synchronizer holds the block in reset from the
# start and no register acts on its start value.
CF_COVER_MODULES := $(CF_TOP_MODULES),$(CF_ERROR_MODULES),$(CF_RESET_MODULES),$(CF_THROUGHPUT_MODULES)
coverage-cf-top:
	@rm -rf $(CF_BUILD)/cov && mkdir -p $(CF_BUILD)/cov
	@$(VERILATOR) $(VERILATOR_COCOTB_FLAGS) --x-initial unique -Mdir $(CURDIR)/$(CF_BUILD)/cov/obj \
	  --top-module $(CF_TOP) $(CF_RTL) > $(CF_BUILD)/cov/build.log 2>&1 || (tail -n 30 $(CF_BUILD)/cov/build.log; \
	  echo "0 passed, 1 failed"; exit 1)
	@$(MAKE) -s -C $(CF_BUILD)/cov/obj -j 4 -f Vtop.mk $(COVERAGE_OPT) > $(CF_BUILD)/cov/make.log 2>&1 || \
	  (tail -n 30 $(CF_BUILD)/cov/make.log; echo "0 passed, 1 failed"; exit 1)
	@( $(call cf_cocotb,$(CF_BUILD)/cov,$(CF_COVER_MODULES)) \
	  ./obj/Vtop +verilator+rand+reset+0 > sim.log 2>&1 ; echo $$? > sim.rc ) ; \
	  grep -E "cf: (pass|FAIL|cover)" $(CF_BUILD)/cov/sim.log | head -n 60 ; tail -n 25 $(CF_BUILD)/cov/sim.log ; \
	  $(VERILATOR_COVERAGE) --annotate $(CF_BUILD)/cov/annotated --annotate-min 1 \
	  $(CF_BUILD)/cov/coverage.dat | tail -n 3 ; \
	  python3 dv/tb/check_results.py --case $@ $(CF_BUILD)/cov coverage.dat cover.yml
