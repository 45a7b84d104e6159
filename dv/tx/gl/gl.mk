# Gate-level runs of the synthesized transmit sequencer

GL_TX_NETLIST ?= $(BUILD)/synth_tx/kdb_tx.v
GL_TX_MODELS = $(GL_CELLS) $(addprefix $(CURDIR)/,$(MACRO_MODELS) $(GL_TX_NETLIST))
GL_TX_SMOKE := $(TX_BUILD)/gl_smoke
GL_TX_XSTART := $(TX_BUILD)/gl_xstart
GL_TX_MODULES ?= test_tx_timing,test_tx_firetime
GL_TX_EVENTS ?= 100

.PHONY: test-gl-tx test-gl-tx-xstart

# Synthesize the transmit sequencer when no netlist is there yet
$(GL_TX_NETLIST):
	@mkdir -p $(dir $@)
	@echo "synthesizing kdb_tx, log in $(dir $@)synth.log"
	@$(call synth_run,kdb_tx,$(TX_F),$(TX_SDC),$(dir $@),,$(TX_MACROS)) > $(dir $@)synth.log 2>&1 \
	  || { tail -n 20 $(dir $@)synth.log; echo "0 passed, 1 failed"; exit 1; }

# Run the timing test and a short fire-time run on the netlist in the testbench top
# The netlist runs compiled in two states, as the slice's does.
test-gl-tx: $(GL_TX_NETLIST)
	@rm -rf $(GL_TX_SMOKE) && mkdir -p $(GL_TX_SMOKE)
	@echo "building the netlist of kdb_tx, log in $(GL_TX_SMOKE)/build.log"
	@$(SIM_COMPILED) $(GL_COMPILED_FLAGS) -Mdir $(CURDIR)/$(GL_TX_SMOKE)/obj --top-module $(TX_TOP) \
	  dv/tx/gl/kdb_tx_gl.vlt $(TX_PACKAGES) $(TX_TB_DIR)/kdb_tx_port_log.sv $(TX_TB_DIR)/kdb_tx_tb.sv \
	  $(GL_TX_MODELS) > $(GL_TX_SMOKE)/build.log 2>&1 \
	  && $(MAKE) -s -C $(GL_TX_SMOKE)/obj -j 2 -f Vtop.mk >> $(GL_TX_SMOKE)/build.log 2>&1 \
	  || { tail -n 30 $(GL_TX_SMOKE)/build.log; echo "0 passed, 1 failed"; exit 1; }
	@( $(call tx_cocotb,$(GL_TX_SMOKE),$(GL_TX_MODULES),$(TX_TOP)) TX_FIRETIME_EVENTS=$(GL_TX_EVENTS) \
	  ./obj/Vtop +verilator+seed+$(TX_SEED) +verilator+rand+reset+2 > sim.log 2>&1; echo $$? > sim.rc ) ; \
	  tail -n 40 $(GL_TX_SMOKE)/sim.log ; python3 dv/tb/check_results.py --case $@ $(GL_TX_SMOKE)

# Start the netlist from X in four states and check its outputs in and after reset
test-gl-tx-xstart: TX_PYTHONPATH := $(TX_PYTHONPATH):$(CURDIR)/dv/tx/gl
test-gl-tx-xstart: $(GL_TX_NETLIST)
	@rm -rf $(GL_TX_XSTART) && mkdir -p $(GL_TX_XSTART)
	@( $(call tx_cocotb,$(GL_TX_XSTART),test_tx_xstart,kdb_tx) \
	  $(SIM_SV) $(SIM_SV_FLAGS) $(SIM_SV_COCOTB_FLAGS) $(SIM_NETLIST_FLAGS) $(GL_TX_MODELS) \
	  $(SIM_TOP) kdb_tx $(SIM_SEED) $(TX_SEED) > sim.log 2>&1; echo $$? > sim.rc ) ; \
	  tail -n 40 $(GL_TX_XSTART)/sim.log ; python3 dv/tb/check_results.py --case $@ $(GL_TX_XSTART)
