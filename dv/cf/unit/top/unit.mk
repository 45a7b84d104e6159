# Color-flow processor top-level smoke test

CF_SMOKE_DIR := dv/cf/unit/top
CF_SMOKE_BUILD := $(BUILD)/cf/smoke
CF_SMOKE_TB := $(CF_SMOKE_DIR)/tb_kdb_cf_smoke.sv

UNIT_TESTS += test-cf-smoke

.PHONY: test-cf-smoke coverage-cf-smoke

# Run the block alone: one ensemble of zeros, back-to-back ensembles, stalls
# and a stop, in a small shape, in the shape with the most gates in flight,
# and in shapes whose hold-off ends on the window tail or on the rows (W 1)
CF_SMOKE_SHAPES := small:-G,N=4,-G,M=3,-G,L=2,-G,B=2,-G,D=16,-G,W=3 \
  credits:-G,N=2,-G,M=2,-G,L=1,-G,B=1,-G,D=64,-G,W=8 \
  wide:-G,N=16,-G,M=14,-G,L=1,-G,B=4,-G,D=16,-G,W=5 \
  lines:-G,N=6,-G,M=6,-G,L=3,-G,B=1,-G,D=24,-G,W=2 \
  window1:-G,N=8,-G,M=5,-G,L=1,-G,B=3,-G,D=32,-G,W=1

test-cf-smoke:
	@mkdir -p $(CF_SMOKE_BUILD)
	@rm -f $(CF_SMOKE_BUILD)/sim_*.log
	@status=0; extra=0; runs=0; \
	for shape in $(CF_SMOKE_SHAPES); do \
	  name=$${shape%%:*}; options=$$(echo $${shape#*:} | tr ',' ' '); \
	  runs=$$((runs + 1)); log=$(CF_SMOKE_BUILD)/sim_$$name.log; \
	  echo "test-cf-smoke: shape $$name, log in $$log"; \
	  $(SIM_SV) $(SIM_SV_FLAGS) $$options -F $(CF_F) $(CF_SMOKE_TB) $(SIM_TOP) tb_kdb_cf_smoke \
	    $(SIM_SEED) 1 > $$log 2>&1 || { status=1; extra=$$((extra + 1)); echo "simulator reported an error"; }; \
	  grep -E "^(pass|FAIL|test |  error|latency|ensemble|hold-off|fewest)|ERROR|Error" $$log | head -n 40 || true; \
	done; \
	cat $(CF_SMOKE_BUILD)/sim_*.log | awk -v extra=$$extra -v runs=$$runs \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != runs) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' \
	  || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-cf-smoke
COVERAGE_DATA += $(CF_SMOKE_BUILD)/coverage/smoke.dat

# Run the same testbench under Verilator for line and branch coverage
coverage-cf-smoke:
	@mkdir -p $(CF_SMOKE_BUILD)/coverage
	@rm -f $(CF_SMOKE_BUILD)/coverage/run.log $(CF_SMOKE_BUILD)/coverage/smoke.dat
	@status=0; extra=0; dir=$(CF_SMOKE_BUILD)/coverage/model; \
	echo "coverage-cf-smoke: building under Verilator"; \
	if $(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" \
	    -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module tb_kdb_cf_smoke -Mdir $$dir \
	    -F $(CF_F) $(CF_SMOKE_TB) > $$dir.build.log 2>&1; then \
	  echo "coverage-cf-smoke: running"; \
	  $$dir/Vtb_kdb_cf_smoke +verilator+seed+1 \
	    +verilator+coverage+file+$(CF_SMOKE_BUILD)/coverage/smoke.dat > $(CF_SMOKE_BUILD)/coverage/run.log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "run reported an error"; }; \
	  grep -E "^(pass|FAIL)|%Error" $(CF_SMOKE_BUILD)/coverage/run.log | head -n 40 || true; \
	else \
	  tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); \
	fi; \
	awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 1) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' \
	  $(CF_SMOKE_BUILD)/coverage/run.log 2>/dev/null || status=1; \
	exit $$status
