export PLATFORM    = asap7
export DESIGN_NAME ?= bnt_node

# The flow starts from the synthesized netlist, which the make target passes in.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(DESIGN_DIR)/bnt_node.sdc

# Slack per corner, GMII hold at the pins, timestamp toggle shifts and unrouted nets, for
# check_layout.py
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corners.tcl

# MACROS
# Only the RAM macros that the netlists instantiate.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram_512x8.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x32.lib \
                         $(LIB_DIR)/fakeram_256x64.lib \
                         $(LIB_DIR)/fakeram_256x128.lib \
                         $(LIB_DIR)/fakeram_512x8.lib \
                         $(LIB_DIR)/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The RAM macros take most of the area, so the core is sized loosely around them.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    = 0.55

# PINS
# Units with a configuration bus have more pins than the edge of a core sized by
# utilization holds on one layer pair, so pins take every track on two pairs.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired with 60 ps to spare, because detailed routing takes back some
# 35 ps on port paths at the fast corner. Every repair before routing also keeps
# 80 ps of setup in hand, because routing took back 64 ps at the slow corner on an
# interlink input path that hold buffers had brought close to zero.
export HOLD_SLACK_MARGIN = 60
export SETUP_SLACK_MARGIN = 80
export POST_CTS_TCL      = $(DESIGN_DIR)/hold_repair.tcl
