# Summation and cascade unit test

RTL_PKG ?= rtl/kdb_pkg.sv

SUM_RTL := $(RTL_PKG) rtl/kdb_adder_tree.sv rtl/kdb_cascade.sv rtl/kdb_beam_sum.sv
SUM_TB := dv/unit/sum/tb_beam_sum.sv
SUM_BUILD := build/sum
SUM_SEED ?= 1
SUM_PERIODS ?= 400

UNIT_TESTS += test-sum

# Run the four-slice chain in the product and layout configurations
.PHONY: test-sum
test-sum:
	@mkdir -p $(SUM_BUILD)
	@rm -f $(SUM_BUILD)/chain_layout*.log
	@status=0; extra=0; \
	for layout in 0 1; do \
	  log=$(SUM_BUILD)/chain_layout$$layout.log; \
	  echo "test-sum: chain, layout $$layout, seed $(SUM_SEED)"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G LAYOUT=$$layout -G SEED=$(SUM_SEED) -G PERIODS=$(SUM_PERIODS) \
	    $(SUM_RTL) $(SUM_TB) $(SIM_TOP) tb_beam_sum $(SIM_SEED) $(SUM_SEED) > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "layout $$layout: simulator reported an error"; }; \
	  grep -E "^(period|slice|hop|cascade|sum) |ERROR" $$log | head -n 20 || true; \
	done; \
	cat $(SUM_BUILD)/chain_layout*.log | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 2) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-sum
COVERAGE_DATA += $(SUM_BUILD)/coverage/layout0.dat $(SUM_BUILD)/coverage/layout1.dat

# Run the same chain under Verilator for line and branch coverage
.PHONY: coverage-sum
coverage-sum:
	@mkdir -p $(SUM_BUILD)/coverage
	@rm -f $(SUM_BUILD)/coverage/*.log $(SUM_BUILD)/coverage/*.dat
	@status=0; extra=0; \
	for layout in 0 1; do \
	  dir=$(SUM_BUILD)/coverage/layout$$layout; log=$(SUM_BUILD)/coverage/run_layout$$layout.log; \
	  echo "coverage-sum: building layout $$layout under Verilator"; \
	  $(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint \
	    -Wno-style -j 2 --top-module tb_beam_sum -GLAYOUT=$$layout -GSEED=$(SUM_SEED) \
	    -GPERIODS=$(SUM_PERIODS) -Mdir $$dir $(SUM_RTL) $(SUM_TB) > $$dir.build.log 2>&1 \
	    || { tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); continue; }; \
	  echo "coverage-sum: running layout $$layout"; \
	  $$dir/Vtb_beam_sum +verilator+seed+$(SUM_SEED) \
	    +verilator+coverage+file+$(SUM_BUILD)/coverage/layout$$layout.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "layout $$layout: run reported an error"; }; \
	  grep -E "^(hop|slice 3)|ERROR|%Error" $$log | head -n 10 || true; \
	done; \
	cat $(SUM_BUILD)/coverage/run_layout*.log 2>/dev/null \
	  | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 2) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
