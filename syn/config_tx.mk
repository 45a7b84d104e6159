# Layout transmit sequencer on ASAP7, 16 elements

export PLATFORM = asap7
export DESIGN_NAME = kdb_tx_layout
export DESIGN_NICKNAME = kdb_tx_layout

# The netlist comes from synthesis of rtl/tx/kdb_tx_layout.f
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE ?= $(dir $(DESIGN_CONFIG))kdb_tx.sdc

# Event page macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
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
export NUM_CORES ?= 4

# Hold repair
# Repair aims 20 ps above zero hold slack, because the fast corner loses a
# few picoseconds of hold slack once the detailed routes are extracted.
export HOLD_SLACK_MARGIN = 20

# Sign-off figures of each corner
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff_tx.tcl
