# Formal proofs, and the same properties as concurrent assertions in the simulator

SHELL := /bin/bash
SBY ?= sby
BUILD ?= build
RTL_DIR ?= rtl
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 150

# Proof jobs as folder/unit:task, each task of folder/unit/unit.sby
# Other blocks add their own jobs and runs to both lists.
FORMAL_JOBS := $(addprefix $(FORMAL_DIR)/, \
	desc_queue:prove desc_queue:cover \
	out_fifo:stream out_fifo:writer out_fifo:cover \
	line_seq:sets line_seq:order line_seq:cover \
	tx_clamp:prove tx_clamp:cover \
	tx_seq:rules tx_seq:spacing tx_seq:cover \
	tx_regs:prove tx_regs:cover)

# Simulator runs as folder/unit:top:sources, the package first
FORMAL_PKG := $(RTL_DIR)/kdb_pkg.sv
TX_FORMAL_PKG := $(RTL_DIR)/tx/kdb_tx_pkg.sv
TX_FORMAL_FIRE := $(RTL_DIR)/tx/kdb_tx_fire_channel.sv,$(RTL_DIR)/tx/kdb_tx_fire.sv
FORMAL_SVA := \
	$(FORMAL_DIR)/desc_queue:tb_kdb_desc_queue_sva:$(FORMAL_PKG),$(RTL_DIR)/kdb_desc_queue.sv \
	$(FORMAL_DIR)/out_fifo:tb_kdb_out_fifo_sva:$(FORMAL_PKG),$(RTL_DIR)/kdb_ram_sp.sv,$(RTL_DIR)/kdb_out_fifo.sv \
	$(FORMAL_DIR)/line_seq:tb_kdb_line_seq_sva:$(FORMAL_PKG),$(RTL_DIR)/kdb_desc_queue.sv,$(RTL_DIR)/kdb_line_seq.sv \
	$(FORMAL_DIR)/tx_clamp:tb_kdb_tx_clamp_sva:$(FORMAL_PKG),$(TX_FORMAL_PKG),$(RTL_DIR)/kdb_rst_sync.sv,$(RTL_DIR)/tx/kdb_tx_fault_sync.sv,$(TX_FORMAL_FIRE) \
	$(FORMAL_DIR)/tx_seq:tb_kdb_tx_seq_sva:$(FORMAL_PKG),$(TX_FORMAL_PKG),$(RTL_DIR)/tx/kdb_tx_sequencer.sv \
	$(FORMAL_DIR)/tx_regs:tb_kdb_tx_regs_sva:$(FORMAL_PKG),$(TX_FORMAL_PKG),$(RTL_DIR)/tx/kdb_tx_event_ram.sv,$(RTL_DIR)/tx/kdb_tx_tables.sv,$(RTL_DIR)/tx/kdb_tx_regs.sv
FORMAL_SEEDS ?= 1 2 3

# Parallel case runner, one job per core unless the project Makefile sets it
RUN_CASES ?= python3 dv/ci/run_cases.py --jobs $(shell nproc) --logs $(BUILD)/logs
formal_job = printf '%s\t%s\t%s\n' "$(1)" "$(3)" "$(2)"

# Name of a failed property in the solver's log, or its place where it has no name
FORMAL_PROPERTY := (?:Assert failed in|Unreached cover statement at) [^:]+: (?:\S+ \((\S+)\)|(\S+))\s*$$

.PHONY: formal formal-sva

# A job passes only if the tool reports PASS within the time limit. Each task
# has its own prefix, because tasks of one file running together would share
# the solver's status database and can fail while it is being created.
formal:
	@mkdir -p $(FORMAL_BUILD); { \
	for job in $(FORMAL_JOBS); do \
	  folder=$${job%%:*}; unit=$${folder##*/}; task=$${job#*:}; \
	  $(call formal_job,$$unit/$$task,timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$$task/$$unit \
	    $$folder/$$unit.sby $$task && grep -q ^PASS $(FORMAL_BUILD)/$$task/$${unit}_$$task/status,$(FORMAL_BUILD)/$${unit}_$$task.log); \
	done; } | $(RUN_CASES) --properties '$(FORMAL_PROPERTY)' --errors 'failed assertion|unreached cover|ERROR|DONE'

# Every seed of every testbench must end with its own result line and no failure
formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva; { \
	for run in $(FORMAL_SVA); do \
	  folder=$${run%%:*}; unit=$${folder##*/}; rest=$${run#*:}; top=$${rest%%:*}; srcs=$$(echo $${rest#*:} | tr ',' ' '); \
	  for seed in $(FORMAL_SEEDS); do \
	    $(call formal_job,$$unit/seed$$seed,$(SIM_SV) $(SIM_SV_FLAGS) $$srcs \
	      $$folder/$$top.sv $(SIM_TOP) $$top $(SIM_SEED) $$seed,$(FORMAL_BUILD)/sva/$${unit}_$$seed.log); \
	  done; \
	done; } | $(RUN_CASES) --require '^1 passed, 0 failed' --refuse '(?i)error|fatal' --errors '(?i)error|fatal'
