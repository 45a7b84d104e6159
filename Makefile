# Kigoma-DBF build and check targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
RTL_DIR ?= rtl
RTL_PKG := $(RTL_DIR)/kdb_pkg.sv
include tools/flow.mk

# Shipped builds, as top:file list
PRODUCT_F := $(RTL_DIR)/kdb_slice.f
LAYOUT_F := $(RTL_DIR)/kdb_slice_layout.f
SHIPPED := kdb_slice:$(PRODUCT_F) kdb_slice_layout:$(LAYOUT_F)
RTL_PACKAGES := $(RTL_DIR)/kdb_pkg.sv $(filter-out %/kdb_pkg.sv,$(shell grep -l '^package ' $(RTL_DIR)/kdb_*.sv))
RTL_MODULES := $(filter-out $(RTL_PACKAGES),$(wildcard $(RTL_DIR)/kdb_*.sv))
SDC := syn/kdb_slice.sdc

# Transmit sequencer, a block of its own with its own package and file list
TX_DIR := $(RTL_DIR)/tx
TX_F := $(TX_DIR)/kdb_tx.f
TX_LAYOUT_F := $(TX_DIR)/kdb_tx_layout.f
TX_SHIPPED := kdb_tx:$(TX_F) kdb_tx_layout:$(TX_LAYOUT_F)
TX_PACKAGES := $(TX_DIR)/kdb_tx_pkg.sv
TX_MODULES := $(filter-out $(TX_PACKAGES),$(wildcard $(TX_DIR)/kdb_tx*.sv))
TX_SDC := syn/kdb_tx.sdc
TX_MACROS := fakeram7_256x256

# Color-flow processor, a block of its own with its own package and file list
CF_DIR := $(RTL_DIR)/cf
CF_F := $(CF_DIR)/kdb_cf.f
CF_SHIPPED := kdb_cf:$(CF_F)
CF_PACKAGES := $(CF_DIR)/kdb_cf_pkg.sv
CF_MODULES := $(filter-out $(CF_PACKAGES),$(wildcard $(CF_DIR)/kdb_cf*.sv))
CF_SDC := syn/kdb_cf.sdc
CF_MACROS := fakeram7_2048x39

# Lint settings, every waiver is explained in its file
LINT_WAIVERS := lint/verilator.vlt
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS)
SLANG ?= slang
SLANG_LINT := $(SLANG) -q --error-limit 20
TX_VERILATOR_LINT := $(VERILATOR_LINT) lint/tx.vlt
CF_VERILATOR_LINT := $(VERILATOR_LINT) $(wildcard lint/cf.vlt)

# Coverage runs are short, so their models compile without optimization, several times faster
COVERAGE_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Unit and top-level test fragments, and the coverage data their runs leave
UNIT_TESTS :=
UNIT_COVERAGE :=
COVERAGE_DATA :=
COVER_POINTS :=
LONG_TESTS :=
include $(wildcard dv/unit/*/unit.mk dv/model/unit.mk dv/tb/tb.mk dv/formal/formal.mk dv/gl/gl.mk dv/tx/unit/*/unit.mk dv/tx/tx.mk dv/tx/gl/gl.mk dv/cf/unit/*/unit.mk dv/cf/cf.mk dv/cf/formal/formal.mk)
TEST_TARGETS := $(UNIT_TESTS) $(if $(wildcard dv/tb/tb.mk),$(filter-out $(UNIT_TESTS),test-top))

.PHONY: help lint test test-long elab synth synth-tx synth-cf pnr pnr-equiv coverage mutants mutants-ci mutants-draw \
  mutants-tx mutants-tx-ci mutants-tx-draw mutants-cf mutants-cf-ci mutants-cf-draw ci-tools versions clean

help:
	@echo "targets: lint test test-long elab synth synth-tx pnr pnr-tx test-gl-tx test-gl-tx-xstart coverage" \
	  "mutants mutants-ci mutants-draw" \
	  "mutants-tx mutants-tx-ci mutants-tx-draw versions clean"

# Parallel runs, one job per core
JOBS ?= $(shell nproc)
RUN_CASES := python3 dv/ci/run_cases.py --jobs $(JOBS) --logs $(BUILD)/logs

# One case for the runner: $(call job,NAME,COMMAND,LOG)
job = printf '%s\t%s\t%s\n' "$(1)" "$(3)" "$(2)"

# Lint each shipped build, then each module on its own
lint:
	@mkdir -p $(BUILD)/lint; { \
	for file in $(RTL_PACKAGES) $(RTL_MODULES); do \
	  name=$$(basename $$file); \
	  $(call job,listed/$$name,grep -qx $$name $(PRODUCT_F) $(LAYOUT_F),$(BUILD)/lint/list_$$name.log); \
	done; \
	for build in $(SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call job,verilator/$$top,$(VERILATOR_LINT) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call job,slang/$$top,$(SLANG_LINT) -F $$list --top $$top,$(BUILD)/lint/slang_$$top.log); \
	  $(call job,verilator-macros/$$top,$(VERILATOR_LINT) +define+KDB_MACROS $(MACRO_MODELS) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$${top}_macros.log); \
	done; \
	for file in $(filter-out %/kdb_slice.sv %/kdb_slice_layout.sv,$(RTL_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call job,verilator/$$top,$(VERILATOR_LINT) -y $(RTL_DIR) $(RTL_PACKAGES) $$file --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call job,slang/$$top,$(SLANG_LINT) -y $(RTL_DIR) -Y .sv $(RTL_PACKAGES) $$file --top $$top,$(BUILD)/lint/slang_$$top.log); \
	done; \
	for file in $(TX_PACKAGES) $(TX_MODULES); do \
	  name=$$(basename $$file); \
	  $(call job,listed/$$name,grep -qx $$name $(TX_F) $(TX_LAYOUT_F),$(BUILD)/lint/list_$$name.log); \
	done; \
	for build in $(TX_SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call job,verilator/$$top,$(TX_VERILATOR_LINT) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call job,slang/$$top,$(SLANG_LINT) -F $$list --top $$top,$(BUILD)/lint/slang_$$top.log); \
	  $(call job,verilator-macros/$$top,$(TX_VERILATOR_LINT) +define+KDB_MACROS $(MACRO_MODELS) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$${top}_macros.log); \
	done; \
	for file in $(filter-out %/kdb_tx.sv %/kdb_tx_layout.sv,$(TX_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call job,verilator/$$top,$(TX_VERILATOR_LINT) -y $(TX_DIR) -y $(RTL_DIR) $(TX_PACKAGES) $$file --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call job,slang/$$top,$(SLANG_LINT) -y $(TX_DIR) -y $(RTL_DIR) -Y .sv $(TX_PACKAGES) $$file --top $$top,$(BUILD)/lint/slang_$$top.log); \
	done; \
	for file in $(CF_PACKAGES) $(CF_MODULES); do \
	  name=$$(basename $$file); \
	  $(call job,listed/$$name,grep -qx $$name $(CF_F),$(BUILD)/lint/list_$$name.log); \
	done; \
	for build in $(CF_SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call job,verilator/$$top,$(CF_VERILATOR_LINT) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call job,slang/$$top,$(SLANG_LINT) -F $$list --top $$top,$(BUILD)/lint/slang_$$top.log); \
	  $(call job,verilator-macros/$$top,$(CF_VERILATOR_LINT) +define+KDB_MACROS $(MACRO_MODELS) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$${top}_macros.log); \
	done; \
	for file in $(filter-out %/kdb_cf.sv,$(CF_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call job,verilator/$$top,$(CF_VERILATOR_LINT) -y $(CF_DIR) -y $(RTL_DIR) $(CF_PACKAGES) $$file --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call job,slang/$$top,$(SLANG_LINT) -y $(CF_DIR) -y $(RTL_DIR) -Y .sv $(CF_PACKAGES) $$file --top $$top,$(BUILD)/lint/slang_$$top.log); \
	done; } | $(RUN_CASES)

# Run every unit and top-level test target
test:
	@$(RUN_CASES) --sub-cases --make $(TEST_TARGETS)

# Top-level tests too long for CI, run for a release
test-long:
	@$(RUN_CASES) --sub-cases --make $(LONG_TESTS)

# Elaborate for synthesis and refuse latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab/modules; { \
	for build in $(SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call job,$$top,$(call elab_check,$$top,-F $$list,$(BUILD)/elab),$(BUILD)/elab/$$top.log); \
	done; \
	for file in $(filter-out %/kdb_slice.sv %/kdb_slice_layout.sv,$(RTL_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call job,$$top,$(call elab_check,$$top,-y $(RTL_DIR) $(RTL_PACKAGES) $$file,$(BUILD)/elab/modules),$(BUILD)/elab/modules/$$top.log); \
	done; \
	for build in $(TX_SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call job,$$top,$(call elab_check,$$top,-F $$list,$(BUILD)/elab),$(BUILD)/elab/$$top.log); \
	done; \
	for file in $(filter-out %/kdb_tx.sv %/kdb_tx_layout.sv,$(TX_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call job,$$top,$(call elab_check,$$top,-y $(TX_DIR) -y $(RTL_DIR) $(TX_PACKAGES) $$file,$(BUILD)/elab/modules),$(BUILD)/elab/modules/$$top.log); \
	done; \
	for build in $(CF_SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call job,$$top,$(call elab_check,$$top,-F $$list,$(BUILD)/elab),$(BUILD)/elab/$$top.log); \
	done; \
	for file in $(filter-out %/kdb_cf.sv,$(CF_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call job,$$top,$(call elab_check,$$top,-y $(CF_DIR) -y $(RTL_DIR) $(CF_PACKAGES) $$file,$(BUILD)/elab/modules),$(BUILD)/elab/modules/$$top.log); \
	done; } | $(RUN_CASES)

# Synthesize the product slice at the slow corner
synth:
	@rm -rf $(BUILD)/synth; mkdir -p $(BUILD)/synth
	@echo "synthesizing kdb_slice, log in $(BUILD)/synth/synth.log"
	@$(call synth_run,kdb_slice,$(PRODUCT_F),$(SDC),$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth/synth.log; echo "0 passed, 1 failed"; exit 1; }
	@$(SYNTH_SUMMARY) $(BUILD)/synth kdb_slice | tee $(BUILD)/synth/summary.txt

# Synthesize the transmit sequencer at the slow corner
synth-tx:
	@rm -rf $(BUILD)/synth_tx; mkdir -p $(BUILD)/synth_tx
	@echo "synthesizing kdb_tx, log in $(BUILD)/synth_tx/synth.log"
	@$(call synth_run,kdb_tx,$(TX_F),$(TX_SDC),$(BUILD)/synth_tx,,$(TX_MACROS)) > $(BUILD)/synth_tx/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth_tx/synth.log; echo "0 passed, 1 failed"; exit 1; }
	@$(SYNTH_SUMMARY) $(BUILD)/synth_tx kdb_tx | tee $(BUILD)/synth_tx/summary.txt

# Synthesize the color-flow processor at the slow corner
synth-cf:
	@rm -rf $(BUILD)/synth_cf; mkdir -p $(BUILD)/synth_cf
	@echo "synthesizing kdb_cf, log in $(BUILD)/synth_cf/synth.log"
	@$(call synth_run,kdb_cf,$(CF_F),$(CF_SDC),$(BUILD)/synth_cf,,$(CF_MACROS)) > $(BUILD)/synth_cf/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth_cf/synth.log; echo "0 passed, 1 failed"; exit 1; }
	@$(SYNTH_SUMMARY) $(BUILD)/synth_cf kdb_cf | tee $(BUILD)/synth_cf/summary.txt

# Place and route the layout slice, check sign-off and prove the routed netlist
# The proof is a chain: each kept module of the hierarchical netlist against
# the same module of the elaborated RTL, with the kept modules below it as
# boxes, then the slice with its units as boxes, then the hierarchical netlist
# against the flat one and the flat one against the routed one, register by
# register.
PNR_SYNTH := $(BUILD)/pnr/synth/kdb_slice_layout.v
PNR_FINAL := $(BUILD)/pnr/flow/results/asap7/kdb_slice_layout/base/6_final.v
PNR_HIER := $(call synth_hier,kdb_slice_layout,$(BUILD)/pnr/synth)
PNR_EQUIV := $(BUILD)/pnr/equiv
PNR_REF := $(PNR_EQUIV)/ref
# The module proofs run three at a time, each on two threads
EQUIV_JOBS ?= 3
# Units of kdb_slice, and the arithmetic cores inside them that are proved on their own
LAYOUT_UNITS := kdb_regs kdb_line_seq kdb_ctx_setup kdb_delay_gen kdb_sample_buf kdb_interp_apod \
  kdb_beam_sum kdb_coherence kdb_baseband
LAYOUT_CORES := kdb_setup_mul kdb_isqrt kdb_delay_engine kdb_split_mul kdb_rsqrt kdb_coh_weight \
  kdb_nco_mixer kdb_cic kdb_fir kdb_out_fifo
LAYOUT_KEPT := $(LAYOUT_UNITS) $(LAYOUT_CORES)
# Parameters of the layout slice for the references that are read from the RTL
LAYOUT_PARAMS := CFG=kdb_pkg::KDB_CFG_LAYOUT

pnr:
	@rm -rf $(BUILD)/pnr; mkdir -p $(BUILD)/pnr/synth
	@echo "synthesizing kdb_slice_layout"
	@start=$$SECONDS; $(call synth_run,kdb_slice_layout,$(LAYOUT_F),$(SDC),$(BUILD)/pnr/synth,$(LAYOUT_KEPT)) > $(BUILD)/pnr/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/synth.log; echo "0 passed, 1 failed"; exit 1; }; \
	echo "synthesis $$((SECONDS - start))" > $(BUILD)/pnr/times.txt
	@$(SYNTH_SUMMARY) $(BUILD)/pnr/synth kdb_slice_layout | grep -v 'passed, ' || true
	@echo "placing and routing, log in $(BUILD)/pnr/flow.log"
	@start=$$SECONDS; KDB_TIME_RESET=1 $(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/pnr/flow \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_SYNTH) \
	  SDC_FILE=$(CURDIR)/$(SDC) $(PNR_FLOW_VARS) > $(BUILD)/pnr/flow.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr/flow.log; echo "0 passed, 1 failed"; exit 1; }; \
	echo "layout flow $$((SECONDS - start))" >> $(BUILD)/pnr/times.txt
	@status=0; $(MAKE) --no-print-directory pnr-equiv || status=1; \
	echo "sign-off checks"; python3 syn/pnr_check.py $(BUILD)/pnr kdb_slice_layout | tee $(BUILD)/pnr/check.log || status=1; \
	exit $$status

# Equivalence chain of the last layout run, also on its own
pnr-equiv:
	@echo "equivalence chain, logs in $(PNR_EQUIV)"; rm -rf $(PNR_EQUIV); mkdir -p $(PNR_EQUIV)
	@$(call equiv_plan,kdb_slice_layout,$(LAYOUT_F),$(PNR_REF),$(LAYOUT_KEPT),$(LAYOUT_PARAMS)) \
	  > $(PNR_EQUIV)/steps.txt || { cat $(PNR_EQUIV)/steps.txt; exit 1; }
	@start=$$SECONDS; xargs -P $(EQUIV_JOBS) -L 1 sh -c 'module=$$1; golden=$$2; shift 2; \
	  $(call equiv_module,"$$@" $$module,$$golden,$(PNR_HIER),$(PNR_EQUIV)/$$module) \
	  > $(PNR_EQUIV)/$$module.log 2>&1' _ < $(PNR_EQUIV)/steps.txt || true; \
	while read -r module golden options; do \
	  $(call equiv_result,$(PNR_EQUIV)/$$module.log,$$module with its kept modules as boxes against its RTL) \
	    | tee -a $(PNR_EQUIV)/results.txt; \
	done < $(PNR_EQUIV)/steps.txt; \
	$(call equiv_netlists,kdb_slice_layout,$(PNR_SYNTH),$(PNR_HIER),$(PNR_EQUIV)/hier) > $(PNR_EQUIV)/hier.log 2>&1; \
	$(call equiv_result,$(PNR_EQUIV)/hier.log,hierarchical netlist against the flat one) | tee -a $(PNR_EQUIV)/results.txt; \
	$(call equiv_netlists,kdb_slice_layout,$(PNR_SYNTH),$(PNR_FINAL),$(PNR_EQUIV)/routed) > $(PNR_EQUIV)/routed.log 2>&1; \
	$(call equiv_result,$(PNR_EQUIV)/routed.log,routed netlist against the flat one) | tee -a $(PNR_EQUIV)/results.txt; \
	echo "equivalence chain $$((SECONDS - start))" >> $(BUILD)/pnr/times.txt
	@steps=$$(( $$(wc -l < $(PNR_EQUIV)/steps.txt) + 2 )); passed=$$($(call equiv_proved,$(PNR_EQUIV)/results.txt)); \
	echo "equivalence: $$passed passed, $$((steps - passed)) failed"; [ "$$passed" -eq "$$steps" ]

# Layout of the transmit sequencer
include syn/pnr_tx.mk

# Line and branch coverage of the RTL from every Verilator run, and the cover points
COVERAGE_GOAL := 90
COVERAGE_TARGETS ?= $(UNIT_COVERAGE) $(if $(wildcard dv/tb/tb.mk),$(filter-out $(UNIT_COVERAGE),coverage-top))

coverage:
	@rm -rf $(BUILD)/coverage; mkdir -p $(BUILD)/coverage
	@echo "coverage: Verilator runs"; \
	$(RUN_CASES) --make $(COVERAGE_TARGETS) | tee $(BUILD)/coverage/runs.log | grep --line-buffered -vE '^[0-9]+ passed, [0-9]+ failed$$'; \
	echo "coverage: RTL lines and branches, goal $(COVERAGE_GOAL)%, and cover points"; \
	python3 dv/coverage/rtl_coverage.py --goal $(COVERAGE_GOAL) --out $(BUILD)/coverage \
	  $(addprefix --cover ,$(COVER_POINTS)) $(COVERAGE_DATA) 2>&1 | tee $(BUILD)/coverage/rtl.log | grep --line-buffered -vE '^[0-9]+ passed, [0-9]+ failed$$'; \
	echo "coverage: annotated sources in $(BUILD)/coverage/annotated"; \
	cat $(BUILD)/coverage/runs.log $(BUILD)/coverage/rtl.log | awk '/^[0-9]+ passed, [0-9]+ failed$$/ \
	  {p += $$1; f += $$3; n++} END {if (n != 2) f++; print p + 0 " passed, " f + 0 " failed"; exit f != 0}'

# Deliberate test bugs, drawn once and run on copies of the tree
mutants-draw:
	@python3 dv/mutants/draw.py

# Allow each run half an hour, because the delay test alone takes several
# minutes and slows down further when every core runs a mutant.
MUTANT_TIMEOUT := 1800

mutants:
	@python3 dv/mutants/run.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

# Every row again, with the baseline of each target taken from the logs of
# the last make test where it ran there
mutants-ci:
	@python3 dv/mutants/run.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) --baseline-logs $(BUILD)/logs

# The transmit sequencer's own table, run on copies in the build folder
TX_MUTANT_RUN := python3 dv/mutants/run.py --block tx --build $(BUILD)/tx_mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-tx-draw:
	@python3 dv/mutants/draw.py --block tx

mutants-tx:
	@$(TX_MUTANT_RUN)

mutants-tx-ci:
	@$(TX_MUTANT_RUN) --baseline-logs $(BUILD)/logs

# The color-flow processor's own table, run on copies in the build folder
CF_MUTANT_RUN := python3 dv/mutants/run.py --block cf --build $(BUILD)/cf_mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-cf-draw:
	@python3 dv/mutants/draw.py --block cf

mutants-cf:
	@$(CF_MUTANT_RUN)

mutants-cf-ci:
	@$(CF_MUTANT_RUN) --baseline-logs $(BUILD)/logs

ci-tools:
	@echo $(TEAM_TOOLS) $(VERILATOR) $(SLANG)

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)
