# Layout slice on ASAP7, 16 channels and 2 beams

export PLATFORM = asap7
export DESIGN_NAME = kdb_slice_layout
export DESIGN_NICKNAME = kdb_slice_layout

# The netlist comes from synthesis of rtl/kdb_slice_layout.f
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE ?= $(dir $(DESIGN_CONFIG))kdb_slice.sdc

# Sample-bank and output FIFO macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100
export NUM_CORES ?= 3

# Hold repair
# Repair aims 20 ps above zero hold slack. It runs on estimated wires after
# the clock tree and after global routing, and the fast corner loses a few
# picoseconds of hold slack once the detailed routes are extracted.
export HOLD_SLACK_MARGIN = 20

# Sign-off figures of each corner
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
