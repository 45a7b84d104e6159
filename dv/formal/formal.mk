# Formal proofs, and the same properties as concurrent assertions in the simulator

SHELL := /bin/bash
SBY ?= sby
BUILD ?= build
RTL_DIR ?= rtl
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 150

# Proof jobs as unit:task, each task of dv/formal/<unit>/<unit>.sby
FORMAL_JOBS := \
	desc_queue:prove desc_queue:cover \
	out_fifo:stream out_fifo:writer out_fifo:cover \
	line_seq:sets line_seq:order line_seq:cover

# Simulator runs as unit:top:sources
FORMAL_PKG := $(RTL_DIR)/kdb_pkg.sv
FORMAL_SVA := \
	desc_queue:tb_kdb_desc_queue_sva:$(RTL_DIR)/kdb_desc_queue.sv \
	out_fifo:tb_kdb_out_fifo_sva:$(RTL_DIR)/kdb_ram_sp.sv,$(RTL_DIR)/kdb_out_fifo.sv \
	line_seq:tb_kdb_line_seq_sva:$(RTL_DIR)/kdb_desc_queue.sv,$(RTL_DIR)/kdb_line_seq.sv
FORMAL_SEEDS ?= 1 2 3

.PHONY: formal formal-sva

# A job passes only if the tool reports PASS within the time limit
formal:
	@mkdir -p $(FORMAL_BUILD); pass=0; fail=0; \
	for job in $(FORMAL_JOBS); do \
	  unit=$${job%%:*}; task=$${job#*:}; log=$(FORMAL_BUILD)/$${unit}_$$task.log; \
	  echo "formal: $$unit $$task"; start=$$SECONDS; \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$$unit \
	    $(FORMAL_DIR)/$$unit/$$unit.sby $$task > $$log 2>&1; status=$$?; \
	  result=$$(cat $(FORMAL_BUILD)/$${unit}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	  [ $$status -eq 124 ] && result="TIMEOUT after $(FORMAL_TIMEOUT) s"; \
	  if [ $$status -eq 0 ] && [ "$$result" = PASS ]; then \
	    echo "  pass  $$unit $$task ($$((SECONDS - start)) s)"; pass=$$((pass + 1)); \
	  else \
	    echo "  FAIL  $$unit $$task: $${result:-ERROR} ($$((SECONDS - start)) s, see $$log)"; \
	    grep -E 'failed assertion|unreached cover|ERROR' $$log | sed 's/.*summary: *//' | head -n 5 | sed 's/^/        /'; \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# Every seed of every testbench must end with its own result line and no failure
formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva; pass=0; fail=0; \
	for run in $(FORMAL_SVA); do \
	  unit=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; srcs=$$(echo $${rest#*:} | tr ',' ' '); \
	  for seed in $(FORMAL_SEEDS); do \
	    log=$(FORMAL_BUILD)/sva/$${unit}_$$seed.log; \
	    echo "formal-sva: $$unit seed $$seed"; \
	    $(SIM_SV) $(SIM_SV_FLAGS) $(FORMAL_PKG) $$srcs $(FORMAL_DIR)/$$unit/$$top.sv \
	      $(SIM_TOP) $$top $(SIM_SEED) $$seed 2>&1 | tee $$log | grep --line-buffered -E '^[a-z_]+: ' | sed 's/^/        /'; \
	    status=$${PIPESTATUS[0]}; \
	    if [ $$status -eq 0 ] && grep -q '^1 passed, 0 failed' $$log && ! grep -qiE 'error|fatal' $$log; then \
	      echo "  pass  $$unit seed $$seed"; pass=$$((pass + 1)); \
	    else \
	      echo "  FAIL  $$unit seed $$seed (see $$log)"; grep -m 5 -iE 'error' $$log | cut -c1-160 | sed 's/^/        /'; \
	      fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
