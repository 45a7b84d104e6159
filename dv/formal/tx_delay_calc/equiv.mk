# Transmit delay calculator of a mutated copy against the product RTL
# Both sides are wrapped so that the write fields are compared only while
# the write is valid, as the fire unit takes them.

GOLDEN_RTL ?= rtl
BUILD ?= build
TX_CALC_EQ_DIR := dv/formal/tx_delay_calc
TX_CALC_EQ_BUILD := $(BUILD)/equiv/tx_delay_calc
TX_CALC_EQ_BUDGET ?= 900
TX_CALC_EQ_RTL := tx/kdb_tx_pkg.sv kdb_isqrt.sv kdb_split_mul.sv tx/kdb_tx_dot_mul.sv tx/kdb_tx_delay_calc.sv

.PHONY: equiv-tx_delay_calc

# Write both source lists, then prove
equiv-tx_delay_calc:
	@mkdir -p $(TX_CALC_EQ_BUILD)
	@printf '%s\n' $(abspath $(addprefix $(GOLDEN_RTL)/,$(TX_CALC_EQ_RTL)) $(TX_CALC_EQ_DIR)/kdb_tx_delay_calc_eq.sv) \
	  > $(TX_CALC_EQ_BUILD)/golden.f
	@printf '%s\n' $(abspath $(addprefix rtl/,$(TX_CALC_EQ_RTL)) $(TX_CALC_EQ_DIR)/kdb_tx_delay_calc_eq.sv) \
	  > $(TX_CALC_EQ_BUILD)/mutant.f
	@echo "equivalence of the transmit delay calculator, qualified outputs, against $(GOLDEN_RTL)"
	@$(call equiv_mutant,kdb_tx_delay_calc_eq,$(TX_CALC_EQ_BUILD)/golden.f,$(TX_CALC_EQ_BUILD)/mutant.f,$(TX_CALC_EQ_BUILD)/run,$(TX_CALC_EQ_BUDGET))
