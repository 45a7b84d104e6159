# Coherence weighting unit tests

RTL_PKG ?= rtl/kdb_pkg.sv

COH_RTL := $(RTL_PKG) rtl/kdb_ram_sp.sv rtl/kdb_split_mul.sv rtl/kdb_rsqrt_rom.sv rtl/kdb_rsqrt.sv \
  rtl/kdb_coh_weight.sv rtl/kdb_coherence.sv
COH_DIR := dv/unit/coherence
COH_BUILD := build/coherence
COH_SEED ?= 1
COH_TICKS ?= 3000

# Runs as name:layout:enable:seed offset:idle. An idle run leaves two line
# table entries unknown, lets idle ticks name them and ends on idle ticks.
COH_RUNS := product:0:1:0:0 product_seed2:0:1:1:0 layout:1:1:2:0 product_off:0:0:3:0 \
  layout_idle:1:0:4:1 product_idle:0:1:5:1
COH_IDLE_ARGS := --unwritten 2 --tail 32

UNIT_TESTS += test-coherence

# Check the root exhaustively and the multiplier at random, then the unit
# against the Python reference
.PHONY: test-coherence
test-coherence:
	@mkdir -p $(COH_BUILD)
	@rm -f $(COH_BUILD)/*.log
	@status=0; extra=0; \
	echo "test-coherence: seed table against its generator, algorithm over every m"; \
	python3 sw/gen_rsqrt_seed.py --out $(COH_BUILD)/kdb_rsqrt_rom.sv --check > $(COH_BUILD)/rom.log 2>&1 \
	  || { status=1; extra=$$((extra + 1)); }; \
	cmp -s $(COH_BUILD)/kdb_rsqrt_rom.sv rtl/kdb_rsqrt_rom.sv \
	  || { status=1; extra=$$((extra + 1)); echo "rtl/kdb_rsqrt_rom.sv differs from its generator"; }; \
	cat $(COH_BUILD)/rom.log; \
	echo "test-coherence: reciprocal square root over every m"; \
	python3 $(COH_DIR)/gen_rsqrt_expect.py $(COH_BUILD)/rsqrt_expect.hex || status=1; \
	$(SIM_SV) $(SIM_SV_FLAGS) -G EXPECT_FILE='"$(COH_BUILD)/rsqrt_expect.hex"' \
	  rtl/kdb_split_mul.sv rtl/kdb_rsqrt_rom.sv rtl/kdb_rsqrt.sv $(COH_DIR)/tb_rsqrt.sv $(SIM_TOP) tb_rsqrt \
	  $(SIM_SEED) $(COH_SEED) > $(COH_BUILD)/rsqrt.log 2>&1 || { status=1; extra=$$((extra + 1)); }; \
	grep -E "checked|passed" $(COH_BUILD)/rsqrt.log || true; \
	echo "test-coherence: split multiplier in every shape of the unit"; \
	$(SIM_SV) $(SIM_SV_FLAGS) -G SEED=$(COH_SEED) rtl/kdb_split_mul.sv $(COH_DIR)/tb_split_mul.sv \
	  $(SIM_TOP) tb_split_mul $(SIM_SEED) $(COH_SEED) > $(COH_BUILD)/split_mul.log 2>&1 \
	  || { status=1; extra=$$((extra + 1)); }; \
	grep -E "passed" $(COH_BUILD)/split_mul.log || true; \
	for run in $(COH_RUNS); do \
	  name=$${run%%:*}; rest=$${run#*:}; layout=$${rest%%:*}; rest=$${rest#*:}; \
	  enable=$${rest%%:*}; rest=$${rest#*:}; offset=$${rest%%:*}; idle=$${rest#*:}; \
	  seed=$$(($(COH_SEED) + offset)); idle_args=; \
	  if [ $$idle = 1 ]; then idle_args="$(COH_IDLE_ARGS)"; fi; \
	  beams=4; if [ $$layout = 1 ]; then beams=2; fi; \
	  echo "test-coherence: $$name, $$beams beams, enable $$enable, seed $$seed, idle $$idle"; \
	  python3 $(COH_DIR)/coh_model.py --beams $$beams --ticks $(COH_TICKS) --seed $$seed \
	    --enable $$enable $$idle_args --out $(COH_BUILD)/$$name || status=1; \
	  $(SIM_SV) $(SIM_SV_FLAGS) -G LAYOUT=$$layout -G ENABLE=$$enable -G SEED=$$seed \
	    -G DATA_DIR='"$(COH_BUILD)/'$$name'"' $(COH_RTL) $(COH_DIR)/tb_coherence.sv \
	    $(SIM_TOP) tb_coherence $(SIM_SEED) $$seed > $(COH_BUILD)/$$name.log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "$$name: simulator reported an error"; }; \
	  grep -E "checked|passed|rror" $(COH_BUILD)/$$name.log | tail -n 4 || true; \
	done; \
	cat $(COH_BUILD)/*.log | awk -v extra=$$extra -v logs=$$(($(words $(COH_RUNS)) + 3)) \
	  '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != logs) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status

UNIT_COVERAGE += coverage-coherence
COVERAGE_DATA += $(COH_BUILD)/coverage/product.dat $(COH_BUILD)/coverage/layout.dat

# Run the product and layout checks under Verilator for line and branch coverage
.PHONY: coverage-coherence
coverage-coherence:
	@mkdir -p $(COH_BUILD)/coverage
	@rm -f $(COH_BUILD)/coverage/*.log $(COH_BUILD)/coverage/*.dat
	@status=0; extra=0; \
	for run in product:0:1:0 layout:1:1:2; do \
	  name=$${run%%:*}; rest=$${run#*:}; layout=$${rest%%:*}; rest=$${rest#*:}; \
	  enable=$${rest%%:*}; offset=$${rest#*:}; seed=$$(($(COH_SEED) + offset)); \
	  beams=4; if [ $$layout = 1 ]; then beams=2; fi; \
	  dir=$(COH_BUILD)/coverage/$$name; log=$(COH_BUILD)/coverage/run_$$name.log; \
	  echo "coverage-coherence: $$name, $$beams beams, seed $$seed"; \
	  python3 $(COH_DIR)/coh_model.py --beams $$beams --ticks $(COH_TICKS) --seed $$seed \
	    --enable $$enable --out $(COH_BUILD)/coverage/$$name.data || status=1; \
	  $(VERILATOR) --binary --timing --assert --coverage-line -MAKEFLAGS "$(COVERAGE_OPT)" -Wno-fatal -Wno-lint -Wno-style -j 2 \
	    --top-module tb_coherence -GLAYOUT=$$layout -GENABLE=$$enable -GSEED=$$seed \
	    -GDATA_DIR='"$(COH_BUILD)/coverage/'$$name'.data"' -Mdir $$dir $(COH_RTL) \
	    $(COH_DIR)/tb_coherence.sv > $$dir.build.log 2>&1 \
	    || { tail -n 20 $$dir.build.log; status=1; extra=$$((extra + 1)); continue; }; \
	  $$dir/Vtb_coherence +verilator+seed+$$seed \
	    +verilator+coverage+file+$(COH_BUILD)/coverage/$$name.dat > $$log 2>&1 \
	    || { status=1; extra=$$((extra + 1)); echo "$$name: run reported an error"; }; \
	  grep -E "ticks checked,|ERROR|%Error" $$log | head -n 10 || true; \
	done; \
	cat $(COH_BUILD)/coverage/run_*.log 2>/dev/null \
	  | awk -v extra=$$extra '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3; n++} \
	  END {f += extra; if (n != 2) f++; print p + 0 " passed, " f " failed"; exit (f != 0)}' || status=1; \
	exit $$status
