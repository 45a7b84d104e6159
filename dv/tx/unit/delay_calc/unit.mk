# Delay calculator unit test

TX_CALC_DIR := dv/tx/unit/delay_calc
TX_CALC_BUILD := $(BUILD)/tx/delay_calc
TX_CALC_RTL := rtl/tx/kdb_tx_pkg.sv rtl/kdb_isqrt.sv rtl/kdb_split_mul.sv \
	rtl/tx/kdb_tx_dot_mul.sv rtl/tx/kdb_tx_delay_calc.sv
TX_CALC_TB := $(TX_CALC_DIR)/tb_delay_calc.sv
TX_CALC_REF := python3 $(TX_CALC_DIR)/delay_ref.py
TX_CALC_SEED ?= 1
TX_CALC_GEOMETRIES ?= 300
TX_CALC_VECTORS := $(TX_CALC_BUILD)/vectors.txt
TX_CALC_META := $(TX_CALC_BUILD)/meta.json

UNIT_TESTS += test-tx-delay_calc

.PHONY: test-tx-delay_calc coverage-tx-delay_calc

# Write the requests and the expected delays of the integer and float64 models
$(TX_CALC_VECTORS): $(TX_CALC_DIR)/delay_ref.py $(TX_CALC_DIR)/unit.mk
	@mkdir -p $(TX_CALC_BUILD)
	$(TX_CALC_REF) gen --vectors $@ --meta $(TX_CALC_META) --seed $(TX_CALC_SEED) \
		--geometries $(TX_CALC_GEOMETRIES)

# Run the requests in the simulator, then compare the delays before rounding with float64
test-tx-delay_calc: $(TX_CALC_VECTORS)
	@rm -f $(TX_CALC_BUILD)/sim.log $(TX_CALC_BUILD)/float64.log $(TX_CALC_BUILD)/taus.txt
	@status=0; extra=0; \
	echo "test-tx-delay_calc: simulator, seed $(TX_CALC_SEED)"; \
	$(SIM_SV) $(SIM_SV_FLAGS) -G VECTORS=\"$(TX_CALC_VECTORS)\" -G TAUS=\"$(TX_CALC_BUILD)/taus.txt\" \
	  $(TX_CALC_RTL) $(TX_CALC_TB) $(SIM_TOP) tb_delay_calc $(SIM_SEED) $(TX_CALC_SEED) \
	  > $(TX_CALC_BUILD)/sim.log 2>&1 \
	  || { status=1; extra=$$((extra + 1)); echo "simulator reported an error"; }; \
	grep -E "^(pass|FAIL|error|tb_delay_calc)|Error|ERROR" $(TX_CALC_BUILD)/sim.log | head -n 40 || true; \
	echo "test-tx-delay_calc: float64 geometry"; \
	$(TX_CALC_REF) check --meta $(TX_CALC_META) --taus $(TX_CALC_BUILD)/taus.txt \
	  > $(TX_CALC_BUILD)/float64.log 2>&1 || status=1; \
	grep -E "^(pass|FAIL|fire clock miss)" $(TX_CALC_BUILD)/float64.log | head -n 20 || true; \
	cat $(TX_CALC_BUILD)/sim.log $(TX_CALC_BUILD)/float64.log \
	  | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 2) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-tx-delay_calc
COVERAGE_DATA += $(TX_CALC_BUILD)/coverage/coverage.dat

# Run the same requests under Verilator for line coverage
coverage-tx-delay_calc: $(TX_CALC_VECTORS)
	@mkdir -p $(TX_CALC_BUILD)/coverage
	@rm -f $(TX_CALC_BUILD)/coverage/run.log $(TX_CALC_BUILD)/coverage/coverage.dat
	@status=0; extra=0; \
	echo "coverage-tx-delay_calc: building under Verilator"; \
	$(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint \
	  -Wno-style -j 2 --top-module tb_delay_calc -GVECTORS='"$(TX_CALC_VECTORS)"' \
	  -GTAUS='"$(TX_CALC_BUILD)/coverage/taus.txt"' -Mdir $(TX_CALC_BUILD)/coverage/obj \
	  $(TX_CALC_RTL) $(TX_CALC_TB) > $(TX_CALC_BUILD)/coverage/build.log 2>&1 \
	  || { tail -n 20 $(TX_CALC_BUILD)/coverage/build.log; status=1; extra=1; }; \
	if [ $$status -eq 0 ]; then \
	  echo "coverage-tx-delay_calc: running"; \
	  $(TX_CALC_BUILD)/coverage/obj/Vtb_delay_calc +verilator+seed+$(TX_CALC_SEED) \
	    +verilator+coverage+file+$(TX_CALC_BUILD)/coverage/coverage.dat > $(TX_CALC_BUILD)/coverage/run.log 2>&1 \
	    || { status=1; extra=1; echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL|error)|%Error" $(TX_CALC_BUILD)/coverage/run.log | head -n 20 || true; \
	fi; \
	cat $(TX_CALC_BUILD)/coverage/run.log 2>/dev/null \
	  | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
