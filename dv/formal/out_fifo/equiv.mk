# Output FIFO of a mutated copy against the product RTL at the product depth

# The storage stays a box on both sides and is compared at its pins.

GOLDEN_RTL ?= rtl
BUILD ?= build
OUT_FIFO_EQ_BUILD := $(BUILD)/equiv/out_fifo
OUT_FIFO_EQ_BUDGET ?= 300
OUT_FIFO_EQ_RTL := kdb_pkg.sv kdb_ram_sp.sv kdb_out_fifo.sv
OUT_FIFO_EQ_BOXES := kdb_ram_sp

.PHONY: equiv-out_fifo

# Write both source lists, then prove
equiv-out_fifo:
	@mkdir -p $(OUT_FIFO_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(OUT_FIFO_EQ_RTL))) > $(OUT_FIFO_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(OUT_FIFO_EQ_RTL))) > $(OUT_FIFO_EQ_BUILD)/mutant.f
	@echo "equivalence of the output FIFO, RAM boxed, against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_out_fifo,$(OUT_FIFO_EQ_BUILD)/golden.f,$(OUT_FIFO_EQ_BUILD)/mutant.f,$(OUT_FIFO_EQ_BUILD)/run,$(OUT_FIFO_EQ_BUDGET),$(OUT_FIFO_EQ_BOXES))
