# Register file and line sequencer unit tests

RTL_PKG ?= rtl/kdb_pkg.sv
CONTROL_DIR := dv/unit/control
CONTROL_BUILD := build/control
CONTROL_REGS_RTL := $(RTL_PKG) rtl/kdb_regs.sv
CONTROL_SEQ_RTL := $(RTL_PKG) rtl/kdb_desc_queue.sv rtl/kdb_line_seq.sv
CONTROL_SEEDS ?= 1 2 3

UNIT_TESTS += test-control

.PHONY: test-control test-control-regs test-control-seq

test-control:
	@mkdir -p $(CONTROL_BUILD)
	@pass=0; fail=0; \
	for target in test-control-regs test-control-seq; do \
	  if $(MAKE) --no-print-directory -f tools/flow.mk -f $(CONTROL_DIR)/unit.mk $$target; then \
	    pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "control: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(CONTROL_BUILD)/regmap_expect.svh: $(CONTROL_DIR)/regmap_expect.py sw/kdb_regmap.py
	@mkdir -p $(CONTROL_BUILD)
	python3 $(CONTROL_DIR)/regmap_expect.py $@

test-control-regs: $(CONTROL_BUILD)/regmap_expect.svh
	@echo "running the register file test in the simulator"
	cd $(CONTROL_BUILD) && $(SIM_SV) $(SIM_SV_FLAGS) +incdir+. \
	  $(addprefix $(CURDIR)/,$(CONTROL_REGS_RTL) $(CONTROL_DIR)/tb_kdb_regs.sv) \
	  $(SIM_TOP) tb_kdb_regs $(SIM_SEED) 1 > regs.log 2>&1; status=$$?; \
	  tail -n 40 regs.log; grep -q "^[0-9]* passed, 0 failed" regs.log && test $$status -eq 0

test-control-seq:
	@mkdir -p $(CONTROL_BUILD)
	@pass=0; fail=0; \
	for seed in $(CONTROL_SEEDS); do \
	  echo "running the line sequencer test in the simulator, seed $$seed"; \
	  if (cd $(CONTROL_BUILD) && $(SIM_SV) $(SIM_SV_FLAGS) \
	      $(addprefix $(CURDIR)/,$(CONTROL_SEQ_RTL) $(CONTROL_DIR)/tb_kdb_line_seq.sv) \
	      $(SIM_TOP) tb_kdb_line_seq $(SIM_SEED) $$seed +seed=$$seed > seq_$$seed.log 2>&1) \
	     && grep -q "^[0-9]* passed, 0 failed" $(CONTROL_BUILD)/seq_$$seed.log; then \
	    pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  tail -n 30 $(CONTROL_BUILD)/seq_$$seed.log; \
	done; \
	echo "line sequencer seeds: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
