# Reciprocal square root of a mutated copy against the product RTL

GOLDEN_RTL ?= rtl
RSQRT_EQ_DIR := dv/formal/rsqrt
RSQRT_EQ_BUILD := build/equiv/rsqrt
RSQRT_EQ_BUDGET ?= 420
RSQRT_EQ_RTL := kdb_rsqrt_rom.sv kdb_split_mul.sv kdb_rsqrt.sv

.PHONY: equiv-rsqrt

# Write both source lists, then prove
equiv-rsqrt:
	@mkdir -p $(RSQRT_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(RSQRT_EQ_RTL)) $(RSQRT_EQ_DIR)/kdb_rsqrt_eq.sv) \
	  > $(RSQRT_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(RSQRT_EQ_RTL)) $(RSQRT_EQ_DIR)/kdb_rsqrt_eq.sv) \
	  > $(RSQRT_EQ_BUILD)/mutant.f
	@echo "equivalence of the reciprocal square root against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_rsqrt_eq,$(RSQRT_EQ_BUILD)/golden.f,$(RSQRT_EQ_BUILD)/mutant.f,$(RSQRT_EQ_BUILD)/run,$(RSQRT_EQ_BUDGET))
