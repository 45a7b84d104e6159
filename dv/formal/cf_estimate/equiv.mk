# Estimator of a mutated copy against the product RTL

BUILD ?= build
GOLDEN_RTL ?= rtl
CF_EST_EQ_BUILD ?= $(BUILD)/equiv/cf_estimate
CF_EST_EQ_BUDGET ?= 600
CF_EST_EQ_RTL := cf/kdb_cf_pkg.sv cf/kdb_cf_delay.sv cf/kdb_cf_log2_rom.sv cf/kdb_cf_exp2_rom.sv \
  cf/kdb_cf_log2.sv cf/kdb_cf_exp2.sv cf/kdb_cf_cordic.sv cf/kdb_cf_estimate.sv

.PHONY: equiv-cf_estimate

# Write both source lists, then prove
equiv-cf_estimate:
	@mkdir -p $(CF_EST_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(CF_EST_EQ_RTL))) > $(CF_EST_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(CF_EST_EQ_RTL))) > $(CF_EST_EQ_BUILD)/mutant.f
	@echo "equivalence of the estimator against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_cf_estimate,$(CF_EST_EQ_BUILD)/golden.f,$(CF_EST_EQ_BUILD)/mutant.f,$(CF_EST_EQ_BUILD)/run,$(CF_EST_EQ_BUDGET))
