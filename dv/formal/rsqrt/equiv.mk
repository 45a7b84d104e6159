# Reciprocal square root of a mutated copy against the product RTL

BUILD ?= build
GOLDEN_RTL ?= rtl
RSQRT_EQ_DIR := dv/formal/rsqrt
RSQRT_EQ_BUILD ?= $(BUILD)/equiv/rsqrt
RSQRT_EQ_SEED ?= 1
RSQRT_EQ_RTL := kdb_rsqrt_rom.sv kdb_split_mul.sv kdb_rsqrt.sv
RSQRT_EQ_GOLDEN := $(patsubst kdb_%,$(RSQRT_EQ_BUILD)/kdb_golden_%,$(RSQRT_EQ_RTL))

.PHONY: equiv-rsqrt

# Rename the golden modules so that both copies compile together, then
# compare them over every input code
equiv-rsqrt:
	@rm -rf $(RSQRT_EQ_BUILD) && mkdir -p $(RSQRT_EQ_BUILD)
	@for file in $(RSQRT_EQ_RTL); do \
	  sed -E 's/\<kdb_(rsqrt_rom|rsqrt|split_mul)\>/kdb_golden_\1/g' $(GOLDEN_RTL)/$$file \
	    > $(RSQRT_EQ_BUILD)/kdb_golden_$${file#kdb_} || exit 1; \
	done
	@echo "comparing the reciprocal square root of rtl with $(GOLDEN_RTL), log in $(RSQRT_EQ_BUILD)/compare.log"
	@start=$$SECONDS; status=0; \
	$(SIM_SV) $(SIM_SV_FLAGS) $(RSQRT_EQ_GOLDEN) $(addprefix rtl/,$(RSQRT_EQ_RTL)) \
	  $(RSQRT_EQ_DIR)/tb_rsqrt_equiv.sv $(SIM_TOP) tb_rsqrt_equiv $(SIM_SEED) $(RSQRT_EQ_SEED) \
	  > $(RSQRT_EQ_BUILD)/compare.log 2>&1 || status=$$?; \
	grep -E "^(latency|[0-9]+ (of|runs)|cycle|equivalence:)" $(RSQRT_EQ_BUILD)/compare.log; \
	grep -q "^equivalence:" $(RSQRT_EQ_BUILD)/compare.log \
	  || { tail -n 20 $(RSQRT_EQ_BUILD)/compare.log; echo "equivalence: error (no verdict, exit $$status)"; }; \
	echo "comparison took $$((SECONDS - start)) s, exit $$status"; \
	if [ $$status -eq 0 ] && grep -qx "equivalence: equivalent" $(RSQRT_EQ_BUILD)/compare.log; then \
	  echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; exit 1; fi
