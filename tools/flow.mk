# Tool commands used by the project Makefile and the unit fragments

# Sources read by the commands below
RTL_DIR ?= rtl
RTL_PKG ?= $(RTL_DIR)/kdb_pkg.sv
MACRO_MODELS ?= $(wildcard $(RTL_DIR)/macros/*.sv)

# SystemVerilog simulator: compiles and runs at once, exits 1 on $error or a failed assertion
SIM_SV ?= poppy sim
SIM_SV_FLAGS ?= --timescale 1ns/1ps
SIM_TOP ?= --top
SIM_SEED ?= --seed

# Gate netlists in four states: cell timing off, two threads for the large flat design
SIM_NETLIST_FLAGS ?= -nospecify --threads 2

# Compiled two-state simulation that takes Verilator's options, for large gate netlists
SIM_COMPILED ?= poppy verilate

# Random start state of every register below a module: $(call SIM_RANDOM_INIT,SEED,MODULE)
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# Verilator, for lint and line and branch coverage
VERILATOR ?= verilator

# Team tools that .ci/run checks for
TEAM_TOOLS := gatesyn laypnr poppy eqcheck
TOOL_VERSIONS := gatesyn --version; laypnr -version; poppy --version; eqcheck --version

# Design rule check after elaboration: $(call elab_check,TOP,SOURCES,OUTDIR)
# SOURCES is "-F list" or "-y folder packages file"
ELAB_FLAGS := --rules chip --no-latches -D KDB_MACROS +libext+.sv
elab_check = gatesyn --run-record $(3)/$(1).run.json lint --top $(1) $(ELAB_FLAGS) \
	$(addprefix --ours ,$(MACRO_MODELS)) --lists $(3)/$(1). $(2)

# Synthesis at the slow corner: $(call synth_run,TOP,FILELIST,SDC,OUTDIR[,KEPT[,MACROS]])
# KEPT names modules that keep the ports of their text; their hierarchical
# netlist is then written as well, to $(call synth_hier,TOP,OUTDIR).
# MACROS names the fakeram Liberty files to read, the slice's two by default.
SYNTH_THREADS ?= 2
SYNTH_MACROS := fakeram7_128x64 fakeram7_2048x39
comma := ,
space := $(subst ,, )
synth_run = gatesyn --run-record $(4)/run.json tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) "$(5)" \
	$(subst $(space),$(comma),$(strip $(or $(6),$(SYNTH_MACROS))))
synth_hier = $(2)/$(1)_hier.v

# Layout of the synthesized netlist: the stock flow with the router in place of OpenROAD
PNR_EXE := $(shell command -v laypnr)
PNR_FLOW_VARS = OPENROAD_EXE=$(PNR_EXE) RUN_RECORD=1

# Equivalence of a mutated unit with the product RTL: $(call equiv_mutant,TOP,GOLDEN_LIST,MUTANT_LIST,OUTDIR,BUDGET_S[,BOXES[,port_controls]])
# BOXES names modules that both sides keep as boxes, compared at their pins.
# port_controls proves that the mutant's clocks pass only buffers and clock
# gates and its clears come from one input, in place of the control rule.
equiv_mutant = tools/mutant_equiv.sh $(1) $(2) $(3) $(4) $(5) "$(strip $(6))" "$(strip $(7))"

# Equivalence of two netlists, register by register: $(call equiv_netlists,TOP,GOLDEN,NETLIST,OUTDIR[,MACROS])
# MACROS names the fakeram Liberty files to read, the slice's two by default.
equiv_netlists = EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) tools/equiv.sh $(if $(5),--macros $(5)) --netlist $(1) $(2) $(3) $(4)

# Equivalence of one kept module of a hierarchical netlist with its RTL: $(call equiv_module,MODULE,FILELIST,NETLIST,OUTDIR)
equiv_module = EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) tools/equiv.sh $(1) $(2) $(3) $(4)

# Equivalence of the top with the kept modules as boxes on both sides:
# $(call equiv_glue,TOP,FILELIST,NETLIST,OUTDIR,MODULES[,MACROS])
equiv_glue = EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) tools/equiv.sh --no-control-rule $(if $(6),--macros $(6)) \
	$(addprefix --box ,$(5)) $(1) $(2) $(3) $(4)

# Elaborated design with its hierarchy, each module under the name that synthesis gives it:
# $(call elab_hier,TOP,FILELIST,OUTFILE,MACROS)
elab_hier = gatesyn elab --top $(1) --keep-hier -D KDB_MACROS \
	$(foreach macro,$(4),--lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib) -o $(3) -F $(2)

# Steps of the equivalence chain of a hierarchical netlist, one line each: the module, the file
# list of its reference and the options of equiv.sh, with the kept modules below it as boxes. The
# reference is the RTL with PARAMS set where that gives the module as synthesis built it, and else
# the elaborated hierarchy in OUTDIR/TOP.f, whose modules have the names that synthesis gives them:
# $(call equiv_plan,TOP,FILELIST,OUTDIR,KEPT,PARAMS)
equiv_plan = python3 tools/equiv_plan.py $(addprefix --param ,$(5)) $(1) $(2) $(3) $(4)

# Result line of an equivalence log under a label, and the count of proofs among such lines:
# $(call equiv_result,LOG,LABEL), $(call equiv_proved,RESULTS)
equiv_result = echo "$(2): $$(grep -m 1 '^equivalence: .* after .* peak memory' $(1) || echo 'no result')"
equiv_proved = grep -c -E ': equivalence: [^ ]+ equivalent after' $(1)

# Budget of each equivalence run in seconds
EQUIV_BUDGET_S ?= 2400

# Summary of a synthesis folder: WNS, TNS, worst endpoint by unit, cells and macros
SYNTH_SUMMARY := python3 tools/synth_summary.py

# cocotb on the simulator: VPI library of the cocotb build that the simulator loads
SIM_SV_COCOTB_FLAGS ?= -vpi $(shell cocotb-config --lib-name-path vpi icarus)
