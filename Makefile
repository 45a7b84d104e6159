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
KNOWN_ISSUES := dv/known_issues.txt

# Lint settings, every waiver is explained in its file
LINT_WAIVERS := lint/verilator.vlt
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS)
SLANG ?= slang
SLANG_LINT := $(SLANG) -q --error-limit 20

# Unit and top-level test fragments
UNIT_TESTS :=
include $(wildcard dv/unit/*/unit.mk dv/model/unit.mk dv/tb/tb.mk dv/formal/formal.mk dv/gl/gl.mk)
TEST_TARGETS := $(UNIT_TESTS) $(if $(wildcard dv/tb/tb.mk),$(filter-out $(UNIT_TESTS),test-top))

.PHONY: help lint test elab synth pnr coverage mutants mutants-ci mutants-draw ci-tools versions clean

help:
	@echo "targets: lint test elab synth pnr coverage mutants mutants-ci mutants-draw versions clean"

# Count one check: $(call tally,NAME,COMMAND,LOG)
define tally
if $(2) > $(3) 2>&1; then echo "  pass  $(1)"; pass=$$((pass + 1)); \
else echo "  FAIL  $(1) (see $(3))"; grep -m 3 -E '%(Error|Warning)|error|warning|ERROR' $(3) | cut -c1-160 | sed 's/^/        /'; fail=$$((fail + 1)); fi
endef

# Run make targets one by one and add up their result lines
# A target that ends without a result line, or exits nonzero with none
# failed, counts as one failure. Failures of targets named in the
# known-issue list are shown but do not fail the run.
define collect
pass=0; fail=0; known=0; mkdir -p $(BUILD)/logs; \
for target in $(1); do \
  echo "== $$target"; \
  log=$(BUILD)/logs/$$target.log; \
  start=$$SECONDS; $(MAKE) --no-print-directory $$target 2>&1 | tee $$log; status=$${PIPESTATUS[0]}; \
  echo "$$target: $$((SECONDS - start)) s, exit $$status" | tee -a $$log; \
  line=$$(grep -oE '[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
  if [ -z "$$line" ]; then passed=0; failed=1; echo "$$target: no result line (exit $$status)"; \
  else passed=$${line%% *}; failed=$$(echo "$$line" | cut -d' ' -f3); fi; \
  if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; echo "$$target: exit $$status"; fi; \
  if [ $$failed -gt 0 ] && [ -f $(KNOWN_ISSUES) ] && grep -qE "^$$target([[:space:]]|$$)" $(KNOWN_ISSUES); then \
    echo "$$target: $$failed failed, listed as a known issue"; known=$$((known + failed)); failed=0; fi; \
  pass=$$((pass + passed)); fail=$$((fail + failed)); \
done; \
echo "$$known known-issue failures not counted"; \
echo "$$pass passed, $$fail failed"; \
[ $$fail -eq 0 ]
endef

# Lint each shipped build, then each module on its own
lint:
	@mkdir -p $(BUILD)/lint; pass=0; fail=0; \
	echo "lint: file lists"; \
	for file in $(RTL_PACKAGES) $(RTL_MODULES); do \
	  name=$$(basename $$file); \
	  $(call tally,listed $$name,grep -qx "$$name" $(PRODUCT_F) $(LAYOUT_F),$(BUILD)/lint/list_$$name.log); \
	done; \
	echo "lint: shipped builds"; \
	for build in $(SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call tally,verilator $$top,$(VERILATOR_LINT) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call tally,slang $$top,$(SLANG_LINT) -F $$list --top $$top,$(BUILD)/lint/slang_$$top.log); \
	  $(call tally,verilator $$top on macros,$(VERILATOR_LINT) +define+KDB_MACROS $(MACRO_MODELS) -F $$list --top-module $$top,$(BUILD)/lint/verilator_$${top}_macros.log); \
	done; \
	echo "lint: modules"; \
	for file in $(filter-out %/kdb_slice.sv %/kdb_slice_layout.sv,$(RTL_MODULES)); do \
	  top=$$(basename $$file .sv); \
	  $(call tally,verilator $$top,$(VERILATOR_LINT) -y $(RTL_DIR) $(RTL_PACKAGES) $$file --top-module $$top,$(BUILD)/lint/verilator_$$top.log); \
	  $(call tally,slang $$top,$(SLANG_LINT) -y $(RTL_DIR) -Y .sv $(RTL_PACKAGES) $$file --top $$top,$(BUILD)/lint/slang_$$top.log); \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# Run every unit and top-level test target
test:
	@$(call collect,$(TEST_TARGETS))

# Elaborate for synthesis and refuse latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab; pass=0; fail=0; \
	echo "elab: shipped builds"; \
	for build in $(SHIPPED); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  $(call tally,elab $$top,$(call elab_check,$$top,-F $$list,$(BUILD)/elab),$(BUILD)/elab/$$top.log); \
	done; \
	echo "elab: modules"; \
	for file in $(filter-out %/kdb_slice.sv %/kdb_slice_layout.sv,$(RTL_MODULES)); do \
	  top=$$(basename $$file .sv); mkdir -p $(BUILD)/elab/modules; \
	  $(call tally,elab $$top,$(call elab_check,$$top,-y $(RTL_DIR) $(RTL_PACKAGES) $$file,$(BUILD)/elab/modules),$(BUILD)/elab/modules/$$top.log); \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# Synthesize the product slice at the slow corner
synth:
	@rm -rf $(BUILD)/synth; mkdir -p $(BUILD)/synth
	@echo "synthesizing kdb_slice, log in $(BUILD)/synth/synth.log"
	@$(call synth_run,kdb_slice,$(PRODUCT_F),$(SDC),$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth/synth.log; echo "0 passed, 1 failed"; exit 1; }
	@$(SYNTH_SUMMARY) $(BUILD)/synth kdb_slice | tee $(BUILD)/synth/summary.txt

# Place and route the layout slice, check sign-off and prove the routed netlist
# The proof is a chain: the RTL against the synthesized netlist, then that
# netlist against the routed one, register by register.
PNR_SYNTH := $(BUILD)/pnr/synth/kdb_slice_layout.v
PNR_FINAL := $(BUILD)/pnr/flow/results/asap7/kdb_slice_layout/base/6_final.v

pnr:
	@rm -rf $(BUILD)/pnr; mkdir -p $(BUILD)/pnr/synth
	@echo "synthesizing kdb_slice_layout"
	@start=$$SECONDS; $(call synth_run,kdb_slice_layout,$(LAYOUT_F),$(SDC),$(BUILD)/pnr/synth) > $(BUILD)/pnr/synth.log 2>&1 \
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
	@echo "checking the synthesized netlist against the RTL"; start=$$SECONDS; \
	$(call equiv_run,kdb_slice_layout,$(LAYOUT_F),$(PNR_SYNTH),$(BUILD)/pnr/equiv_rtl,$(BUILD)/pnr/synth/stages) \
	  > $(BUILD)/pnr/equiv_rtl.log 2>&1; tail -n 3 $(BUILD)/pnr/equiv_rtl.log; \
	echo "equivalence to synthesis $$((SECONDS - start))" >> $(BUILD)/pnr/times.txt
	@echo "checking the routed netlist against the synthesized one"; start=$$SECONDS; \
	$(call equiv_netlists,kdb_slice_layout,$(PNR_SYNTH),$(PNR_FINAL),$(BUILD)/pnr/equiv_routed) \
	  > $(BUILD)/pnr/equiv_routed.log 2>&1; tail -n 3 $(BUILD)/pnr/equiv_routed.log; \
	echo "equivalence to layout $$((SECONDS - start))" >> $(BUILD)/pnr/times.txt
	@echo "sign-off checks"; python3 syn/pnr_check.py $(BUILD)/pnr kdb_slice_layout | tee $(BUILD)/pnr/check.log

# Line and branch coverage of the testbenches that run under Verilator
COVERAGE_GOAL := 90
COVERAGE_TARGETS ?= $(UNIT_COVERAGE) $(if $(wildcard dv/tb/tb.mk),coverage-top)

coverage:
	@rm -rf $(BUILD)/coverage; mkdir -p $(BUILD)/coverage
	@$(call collect,$(COVERAGE_TARGETS)) > $(BUILD)/coverage/runs.log 2>&1; \
	status=$$?; grep -E '^==|passed, [0-9]+ failed$$' $(BUILD)/coverage/runs.log; \
	files=$$(find $(BUILD) -name '*.dat' -path '*cov*' -not -name '*__verFiles.dat' -not -path '$(BUILD)/mutants/*'); \
	pass=0; fail=0; [ $$status -eq 0 ] && pass=1 || fail=1; \
	if [ -z "$$files" ]; then echo "coverage: no coverage data"; fail=$$((fail + 1)); fi; \
	for type in line branch; do \
	  [ -z "$$files" ] && break; \
	  total=$$($(VERILATOR)_coverage --filter-type $$type --annotate $(BUILD)/coverage/$$type \
	    --annotate-min 1 $$files | grep -oE '[0-9.]+%' | tail -n 1 | tr -d %); \
	  if [ -n "$$total" ] && awk "BEGIN {exit !($$total >= $(COVERAGE_GOAL))}"; then \
	    echo "coverage: $$type $$total% (goal $(COVERAGE_GOAL)%)"; pass=$$((pass + 1)); \
	  else echo "coverage: $$type $${total:-unknown}% below the goal of $(COVERAGE_GOAL)%"; fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# Deliberate test bugs, drawn once and run on copies of the tree
mutants-draw:
	@python3 dv/mutants/draw.py

mutants:
	@python3 dv/mutants/run.py --all

# The baseline of each unit comes from the logs of the last make test
mutants-ci:
	@python3 dv/mutants/run.py --baseline-logs $(BUILD)/logs

ci-tools:
	@echo $(TEAM_TOOLS) $(VERILATOR) $(SLANG)

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)
