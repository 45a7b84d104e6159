# Ingest of a mutated copy against the product RTL

BUILD ?= build
GOLDEN_RTL ?= rtl
CF_INGEST_EQ_BUILD ?= $(BUILD)/equiv/cf_ingest
CF_INGEST_EQ_BUDGET ?= 600
CF_INGEST_EQ_RTL := cf/kdb_cf_pkg.sv cf/kdb_cf_ingest_buffers.sv cf/kdb_cf_ingest.sv

.PHONY: equiv-cf_ingest

# Write both source lists, then prove
equiv-cf_ingest:
	@mkdir -p $(CF_INGEST_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(CF_INGEST_EQ_RTL))) > $(CF_INGEST_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(CF_INGEST_EQ_RTL))) > $(CF_INGEST_EQ_BUILD)/mutant.f
	@echo "equivalence of the ingest against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_cf_ingest,$(CF_INGEST_EQ_BUILD)/golden.f,$(CF_INGEST_EQ_BUILD)/mutant.f,$(CF_INGEST_EQ_BUILD)/run,$(CF_INGEST_EQ_BUDGET))
