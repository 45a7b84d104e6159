# Delay engine of a mutated copy against the product RTL

# A fault in the facing sum first shows at an output 174 cycles after reset
# and took 501 s to find, so the budget is 600 s.

GOLDEN_RTL ?= rtl
BUILD ?= build
DELAY_ENGINE_EQ_DIR := dv/formal/delay_engine
DELAY_ENGINE_EQ_BUILD := $(BUILD)/equiv/delay_engine
DELAY_ENGINE_EQ_BUDGET ?= 600
DELAY_ENGINE_EQ_RTL := kdb_pkg.sv kdb_delay_engine.sv

.PHONY: equiv-delay_engine

# Write both source lists, then prove
equiv-delay_engine:
	@mkdir -p $(DELAY_ENGINE_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(DELAY_ENGINE_EQ_RTL)) $(DELAY_ENGINE_EQ_DIR)/kdb_delay_engine_eq.sv) \
	  > $(DELAY_ENGINE_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(DELAY_ENGINE_EQ_RTL)) $(DELAY_ENGINE_EQ_DIR)/kdb_delay_engine_eq.sv) \
	  > $(DELAY_ENGINE_EQ_BUILD)/mutant.f
	@echo "equivalence of the delay engine against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_delay_engine_eq,$(DELAY_ENGINE_EQ_BUILD)/golden.f,$(DELAY_ENGINE_EQ_BUILD)/mutant.f,$(DELAY_ENGINE_EQ_BUILD)/run,$(DELAY_ENGINE_EQ_BUDGET))
