# Gate-level runs of the synthesized layout slice

GL_NETLIST ?= $(BUILD)/pnr/synth/kdb_slice_layout.v
GL_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_MODELS = $(GL_CELLS) $(addprefix $(CURDIR)/,$(MACRO_MODELS) $(GL_NETLIST))
GL_SMOKE := $(ENV_BUILD)/gl_smoke
GL_COMPILED_FLAGS = -cc --exe --vpi --prefix Vtop -o Vtop --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
  $(COCOTB_SHARE)/lib/verilator/verilator.cpp

.PHONY: test-gl test-gl-xstart

# Synthesize the layout slice when no netlist is there yet
$(GL_NETLIST):
	@mkdir -p $(dir $@)
	@echo "synthesizing kdb_slice_layout, log in $(dir $@)synth.log"
	@$(call synth_run,kdb_slice_layout,$(LAYOUT_F),$(SDC),$(dir $@)) > $(dir $@)synth.log 2>&1 \
	  || { tail -n 20 $(dir $@)synth.log; echo "0 passed, 1 failed"; exit 1; }

# Run the smoke test on the netlist, with the kit's cell models and the macro models
# The netlist runs compiled in two states, because the four-state run takes
# seconds for each clock of the flat netlist.
test-gl: $(GL_NETLIST)
	@rm -rf $(GL_SMOKE) && mkdir -p $(GL_SMOKE)
	@echo "building the netlist of kdb_slice_layout, log in $(GL_SMOKE)/build.log"
	@$(SIM_COMPILED) $(GL_COMPILED_FLAGS) -Mdir $(CURDIR)/$(GL_SMOKE)/obj --top-module kdb_gl_top \
	  dv/gl/kdb_gl_top.vlt $(RTL_PKG) dv/gl/kdb_gl_top.sv $(GL_MODELS) > $(GL_SMOKE)/build.log 2>&1 \
	  && $(MAKE) -s -C $(GL_SMOKE)/obj -j 2 -f Vtop.mk >> $(GL_SMOKE)/build.log 2>&1 \
	  || { tail -n 30 $(GL_SMOKE)/build.log; echo "0 passed, 1 failed"; exit 1; }
	@( $(call env_cocotb,$(GL_SMOKE),test_smoke,kdb_gl_top) \
	  ./obj/Vtop +verilator+seed+$(ENV_SEED) +verilator+rand+reset+2 > sim.log 2>&1; echo $$? > sim.rc ) ; \
	  tail -n 40 $(GL_SMOKE)/sim.log ; python3 $(ENV_DIR)/check_results.py $(GL_SMOKE)

# Start the netlist from X in four states and check every control output and status read after reset
test-gl-xstart: ENV_PYTHONPATH := $(ENV_PYTHONPATH):$(CURDIR)/dv/gl
test-gl-xstart: $(GL_NETLIST)
	@$(call env_run,gl_xstart,test_xstart,kdb_slice_layout,$(SIM_NETLIST_FLAGS) $(GL_MODELS))
