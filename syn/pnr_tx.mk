# Layout of the transmit sequencer at 16 elements, its sign-off checks and equivalence chain

TX_PNR := $(BUILD)/pnr_tx
TX_PNR_SYNTH := $(TX_PNR)/synth/kdb_tx_layout.v
TX_PNR_HIER := $(call synth_hier,kdb_tx_layout,$(TX_PNR)/synth)
TX_PNR_FINAL := $(TX_PNR)/flow/results/asap7/kdb_tx_layout/base/6_final.v
TX_PNR_EQUIV := $(TX_PNR)/equiv
TX_PNR_CORES ?= 4

# Kept modules, each proved on its own with the kept modules below it as boxes
# The arithmetic cores have no reset. Synthesis names the bits of arrays as
# registers, and the references name them alike.
TX_CORES := kdb_isqrt kdb_split_mul kdb_tx_dot_mul
TX_UNITS := kdb_tx_tables kdb_tx_regs kdb_tx_sequencer kdb_tx_delay_calc kdb_tx_fire
TX_TOP_UNITS := kdb_tx_regs kdb_tx_sequencer kdb_tx_delay_calc kdb_tx_fire
TX_STEP_OPTIONS := --macros $(TX_MACROS) --names flat
$(foreach core,$(TX_CORES),$(eval TX_OPTIONS_$(core) := --no-reset))
TX_OPTIONS_kdb_tx_regs := --box kdb_tx_tables
TX_OPTIONS_kdb_tx_delay_calc := $(addprefix --box ,$(TX_CORES))
TX_PNR_REF := $(TX_PNR_EQUIV)/ref/kdb_tx_layout.sv

# One step of the chain and its result line: $(call tx_step,MODULE,LABEL,COMMAND)
tx_step = $(3) > $(TX_PNR_EQUIV)/$(1).log 2>&1; \
	$(call equiv_result,$(TX_PNR_EQUIV)/$(1).log,$(2)) | tee -a $(TX_PNR_EQUIV)/results.txt;

.PHONY: pnr-tx pnr-tx-equiv

# The chain proves each kept module against its RTL, the block with the units
# as boxes, then the hierarchical netlist against the flat one and the flat one
# against the routed one, register by register. A box cannot take the type
# parameters of the units, so the references come from the elaborated
# hierarchy, in which each module has its parameters fixed and the name that
# synthesis gives it. The steps run one at a time.
pnr-tx:
	@rm -rf $(TX_PNR); mkdir -p $(TX_PNR)/synth
	@echo "synthesizing kdb_tx_layout"
	@start=$$SECONDS; $(call synth_run,kdb_tx_layout,$(TX_LAYOUT_F),$(TX_SDC),$(TX_PNR)/synth,$(TX_CORES) $(TX_UNITS),$(TX_MACROS)) \
	  > $(TX_PNR)/synth.log 2>&1 || { tail -n 20 $(TX_PNR)/synth.log; echo "0 passed, 1 failed"; exit 1; }; \
	echo "synthesis $$((SECONDS - start))" > $(TX_PNR)/times.txt
	@$(SYNTH_SUMMARY) $(TX_PNR)/synth kdb_tx_layout | grep -v 'passed, ' || true
	@echo "placing and routing, log in $(TX_PNR)/flow.log"
	@start=$$SECONDS; KDB_TIME_RESET=1 $(MAKE) -C $(TX_PNR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config_tx.mk WORK_HOME=$(CURDIR)/$(TX_PNR)/flow \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(TX_PNR_SYNTH) NUM_CORES=$(TX_PNR_CORES) \
	  SDC_FILE=$(CURDIR)/$(TX_SDC) $(PNR_FLOW_VARS) > $(TX_PNR)/flow.log 2>&1 \
	  || { tail -n 30 $(TX_PNR)/flow.log; echo "0 passed, 1 failed"; exit 1; }; \
	echo "layout flow $$((SECONDS - start))" >> $(TX_PNR)/times.txt
	@status=0; $(MAKE) --no-print-directory pnr-tx-equiv || status=1; \
	echo "sign-off checks"; python3 syn/pnr_check.py $(TX_PNR) kdb_tx_layout '--clear=fault clamp' | tee $(TX_PNR)/check.log \
	  || status=1; exit $$status

# Equivalence chain of the last layout run, also on its own
pnr-tx-equiv:
	@echo "equivalence chain, logs in $(TX_PNR_EQUIV)"; rm -rf $(TX_PNR_EQUIV); mkdir -p $(dir $(TX_PNR_REF))
	@$(call elab_hier,kdb_tx_layout,$(TX_LAYOUT_F),$(TX_PNR_REF),$(TX_MACROS)) > $(TX_PNR_REF).log 2>&1 \
	  && realpath $(TX_PNR_REF) > $(basename $(TX_PNR_REF)).f \
	  || { tail -n 20 $(TX_PNR_REF).log; echo "0 passed, 1 failed"; exit 1; }
	@start=$$SECONDS; \
	$(foreach module,$(TX_CORES) $(TX_UNITS),$(call tx_step,$(module),$(module) against its RTL,\
	  $(call equiv_module,$(TX_STEP_OPTIONS) $(TX_OPTIONS_$(module)) $(module),$(basename $(TX_PNR_REF)).f,$(TX_PNR_HIER),$(TX_PNR_EQUIV)/$(module)))) \
	$(call tx_step,glue,block with the units as boxes against its RTL,\
	  $(call equiv_glue,kdb_tx_layout,$(basename $(TX_PNR_REF)).f,$(TX_PNR_HIER),$(TX_PNR_EQUIV)/glue,$(TX_TOP_UNITS),$(TX_MACROS))) \
	$(call tx_step,hier,hierarchical netlist against the flat one,\
	  $(call equiv_netlists,kdb_tx_layout,$(TX_PNR_SYNTH),$(TX_PNR_HIER),$(TX_PNR_EQUIV)/hier,$(TX_MACROS))) \
	$(call tx_step,routed,routed netlist against the flat one,\
	  $(call equiv_netlists,kdb_tx_layout,$(TX_PNR_SYNTH),$(TX_PNR_FINAL),$(TX_PNR_EQUIV)/routed,$(TX_MACROS))) \
	echo "equivalence chain $$((SECONDS - start))" >> $(TX_PNR)/times.txt
	@steps=$(words $(TX_CORES) $(TX_UNITS) glue hier routed); passed=$$($(call equiv_proved,$(TX_PNR_EQUIV)/results.txt)); \
	echo "equivalence: $$passed passed, $$((steps - passed)) failed"; [ "$$passed" -eq "$$steps" ]
