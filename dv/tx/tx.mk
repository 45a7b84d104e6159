# Transmit sequencer model and top-level tests

TX_BUILD := $(BUILD)/tx
TX_TB_DIR := dv/tx/tb
TX_MODEL_DIR := dv/tx/model
TX_RTL_LIST ?= $(CURDIR)/rtl/tx/kdb_tx.f
TX_RTL := -F $(TX_RTL_LIST) $(CURDIR)/$(TX_TB_DIR)/kdb_tx_port_log.sv \
  $(CURDIR)/$(TX_TB_DIR)/kdb_tx_tb.sv
TX_TOP := kdb_tx_tb
TX_PYTHONPATH := $(CURDIR)/$(TX_TB_DIR):$(CURDIR)/$(TX_MODEL_DIR):$(CURDIR)/sw
TX_SEED ?= 1
TX_TOP_MODULES ?= test_tx_timing,test_tx_coded,test_tx_reset,test_tx_firetime
TX_FIRETIME_CI ?= 100
TX_FIRETIME_FULL ?= 1000
PYTHON ?= python3

# Simulator recipe for cocotb, as for the slice
COCOTB_PYTHON ?= $(shell python3 -m cocotb_tools.config --python-bin)
COCOTB_LIBPYTHON ?= $(shell python3 -m cocotb_tools.config --libpython)
COCOTB_ENTRY ?= $(shell python3 -m cocotb_tools.config --pygpi-entry-point)
COCOTB_LIB_DIR ?= $(shell python3 -m cocotb_tools.config --lib-dir)
COCOTB_SHARE ?= $(shell python3 -m cocotb_tools.config --share)

# cocotb environment of one run: $(1) build folder, $(2) test modules, $(3) top
tx_cocotb = cd $(1) && \
  COCOTB_TEST_MODULES=$(2) COCOTB_TOPLEVEL=$(3) COCOTB_RESULTS_FILE=results.xml \
  COCOTB_RANDOM_SEED=$(TX_SEED) KDB_SEED=$(TX_SEED) KDB_BUILD=$(CURDIR)/$(1) \
  PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) GPI_USERS='$(COCOTB_LIBPYTHON);$(COCOTB_ENTRY)' \
  PYTHONPATH=$(TX_PYTHONPATH) PYTHONDONTWRITEBYTECODE=1

# One simulator run: $(1) name, $(2) test modules, $(3) extra environment
tx_run = rm -rf $(TX_BUILD)/$(1) && mkdir -p $(TX_BUILD)/$(1) && \
  ( $(call tx_cocotb,$(TX_BUILD)/$(1),$(2),$(TX_TOP)) $(3) \
    $(SIM_SV) $(SIM_SV_FLAGS) $(SIM_SV_COCOTB_FLAGS) $(TX_RTL) \
    $(SIM_TOP) $(TX_TOP) $(SIM_SEED) $(TX_SEED) > sim.log 2>&1; echo $$? > sim.rc ) ; \
  tail -n 40 $(TX_BUILD)/$(1)/sim.log ; \
  python3 dv/tb/check_results.py --case $@ $(TX_BUILD)/$(1)

UNIT_TESTS += test-tx-model test-tx-top
UNIT_COVERAGE += coverage-tx-top
COVERAGE_DATA += $(TX_BUILD)/cov/coverage.dat
COVER_POINTS += $(TX_BUILD)/cov/cover.yml
LONG_TESTS += test-tx-firetime

.PHONY: test-tx-model test-tx-top test-tx-firetime coverage-tx-top

# Model, host call and geometry self-tests, without RTL
test-tx-model:
	@mkdir -p $(TX_BUILD)/model
	@PYTHONPATH=$(TX_PYTHONPATH) PYTHONPYCACHEPREFIX=$(TX_BUILD)/model/pycache $(PYTHON) -m pytest \
	  -p no:cacheprovider -q dv/tx/model/tests --junitxml=$(TX_BUILD)/model/results.xml \
	  > $(TX_BUILD)/model/pytest.log 2>&1; echo $$? > $(TX_BUILD)/model/sim.rc; \
	  tail -n 20 $(TX_BUILD)/model/pytest.log; \
	  python3 dv/tb/check_results.py --case $@ $(TX_BUILD)/model

# Single-instance top-level tests, with the CI subset of the fire-time events
test-tx-top:
	@$(call tx_run,top,$(TX_TOP_MODULES),TX_FIRETIME_EVENTS=$(TX_FIRETIME_CI))

# Every fire-time event of the target
test-tx-firetime:
	@$(call tx_run,firetime,test_tx_firetime,TX_FIRETIME_EVENTS=$(TX_FIRETIME_FULL))

# Line and branch coverage of the single-instance tests. Every flop starts at 1, because
# a synchronized reset that starts at 0 never falls, and the flops it sets would stay clear.
coverage-tx-top:
	@rm -rf $(TX_BUILD)/cov && mkdir -p $(TX_BUILD)/cov
	@$(VERILATOR) $(VERILATOR_COCOTB_FLAGS) --x-initial unique -Mdir $(CURDIR)/$(TX_BUILD)/cov/obj --top-module $(TX_TOP) \
	  $(TX_RTL) > $(TX_BUILD)/cov/build.log 2>&1 || (tail -n 30 $(TX_BUILD)/cov/build.log; \
	  echo "0 passed, 1 failed"; exit 1)
	@$(MAKE) -s -C $(TX_BUILD)/cov/obj -j 2 -f Vtop.mk $(COVERAGE_OPT) > $(TX_BUILD)/cov/make.log 2>&1 || \
	  (tail -n 30 $(TX_BUILD)/cov/make.log; echo "0 passed, 1 failed"; exit 1)
	@( $(call tx_cocotb,$(TX_BUILD)/cov,$(TX_TOP_MODULES),$(TX_TOP)) TX_FIRETIME_EVENTS=$(TX_FIRETIME_CI) \
	  ./obj/Vtop +verilator+rand+reset+1 > sim.log 2>&1 ; echo $$? > sim.rc ) ; tail -n 40 $(TX_BUILD)/cov/sim.log ; \
	  $(VERILATOR_COVERAGE) --annotate $(TX_BUILD)/cov/annotated --annotate-min 1 \
	  $(TX_BUILD)/cov/coverage.dat | tail -n 3 ; \
	  python3 dv/tb/check_results.py --case $@ $(TX_BUILD)/cov coverage.dat cover.yml

# Four instances on one 256-element probe: errors, fault clamp and the links between instances
TX_CHAIN_TOP := kdb_tx_chain4
TX_CHAIN_RTL := -F $(TX_RTL_LIST) $(CURDIR)/$(TX_TB_DIR)/kdb_tx_port_log.sv \
  $(CURDIR)/$(TX_TB_DIR)/kdb_tx_chain4.sv
TX_CHAIN_MODULES ?= test_tx_errors,test_tx_safety,test_tx_chain

# One run on the four-instance top: $(1) name, $(2) test modules
tx_chain_run = rm -rf $(TX_BUILD)/$(1) && mkdir -p $(TX_BUILD)/$(1) && \
  ( $(call tx_cocotb,$(TX_BUILD)/$(1),$(2),$(TX_CHAIN_TOP)) \
    $(SIM_SV) $(SIM_SV_FLAGS) $(SIM_SV_COCOTB_FLAGS) $(TX_CHAIN_RTL) \
    $(SIM_TOP) $(TX_CHAIN_TOP) $(SIM_SEED) $(TX_SEED) > sim.log 2>&1; echo $$? > sim.rc ) ; \
  tail -n 40 $(TX_BUILD)/$(1)/sim.log ; \
  python3 dv/tb/check_results.py --case $@ $(TX_BUILD)/$(1)

UNIT_TESTS += test-tx-errors test-tx-safety test-tx-chain

.PHONY: test-tx-errors test-tx-safety test-tx-chain coverage-tx-chain

test-tx-errors:
	@$(call tx_chain_run,errors,test_tx_errors)

test-tx-safety:
	@$(call tx_chain_run,safety,test_tx_safety)

test-tx-chain:
	@$(call tx_chain_run,chain,test_tx_chain)

# Line and branch coverage of the four-instance tests, outside CI for its run time. The model is
# compiled optimized, since unoptimized it ran about eight times slower. The build leaves the
# RTL's assertions out, because two-state flops start at 0 before the first reset, and the
# simulator runs check them.
coverage-tx-chain:
	@rm -rf $(TX_BUILD)/cov_chain && mkdir -p $(TX_BUILD)/cov_chain
	@$(VERILATOR) $(VERILATOR_COCOTB_FLAGS) --no-assert -Mdir $(CURDIR)/$(TX_BUILD)/cov_chain/obj \
	  --top-module $(TX_CHAIN_TOP) $(TX_CHAIN_RTL) > $(TX_BUILD)/cov_chain/build.log 2>&1 || \
	  (tail -n 30 $(TX_BUILD)/cov_chain/build.log; echo "0 passed, 1 failed"; exit 1)
	@$(MAKE) -s -C $(TX_BUILD)/cov_chain/obj -j 2 -f Vtop.mk \
	  > $(TX_BUILD)/cov_chain/make.log 2>&1 || \
	  (tail -n 30 $(TX_BUILD)/cov_chain/make.log; echo "0 passed, 1 failed"; exit 1)
	@( $(call tx_cocotb,$(TX_BUILD)/cov_chain,$(TX_CHAIN_MODULES),$(TX_CHAIN_TOP)) \
	  ./obj/Vtop > sim.log 2>&1 ; echo $$? > sim.rc ) ; tail -n 40 $(TX_BUILD)/cov_chain/sim.log ; \
	  $(VERILATOR_COVERAGE) --annotate $(TX_BUILD)/cov_chain/annotated --annotate-min 1 \
	  $(TX_BUILD)/cov_chain/coverage.dat | tail -n 3 ; \
	  python3 dv/tb/check_results.py --case $@ $(TX_BUILD)/cov_chain coverage.dat
include $(wildcard dv/tx/murphi/model.mk)
