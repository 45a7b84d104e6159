# Clutter filter of a mutated copy against the product RTL, with its lanes as boxes

BUILD ?= build
GOLDEN_RTL ?= rtl
CF_CLUTTER_EQ_BUILD ?= $(BUILD)/equiv/cf_clutter
CF_CLUTTER_EQ_BUDGET ?= 600
CF_CLUTTER_EQ_RTL := cf/kdb_cf_pkg.sv cf/kdb_cf_clutter_reader.sv cf/kdb_cf_clutter_lane.sv cf/kdb_cf_clutter.sv

# Keep the lanes with their multipliers as boxes, so that the search covers
# the reader and the control logic
CF_CLUTTER_EQ_BOXES := kdb_cf_clutter_lane

# Prove the clocks and clears plain in place of the pulse rule, because a
# dropped reset leaves a register without a counterpart until its first load
CF_CLUTTER_EQ_CONTROLS := port_controls

.PHONY: equiv-cf_clutter

# Write both source lists, then prove
equiv-cf_clutter:
	@mkdir -p $(CF_CLUTTER_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(CF_CLUTTER_EQ_RTL))) > $(CF_CLUTTER_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(CF_CLUTTER_EQ_RTL))) > $(CF_CLUTTER_EQ_BUILD)/mutant.f
	@echo "equivalence of the clutter filter against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_cf_clutter,$(CF_CLUTTER_EQ_BUILD)/golden.f,$(CF_CLUTTER_EQ_BUILD)/mutant.f,$(CF_CLUTTER_EQ_BUILD)/run,$(CF_CLUTTER_EQ_BUDGET),$(CF_CLUTTER_EQ_BOXES),$(CF_CLUTTER_EQ_CONTROLS))
