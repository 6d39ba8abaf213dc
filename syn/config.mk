# Layout of bby_top or one of its units on ASAP7

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# The unit and its synthesized netlist come from the command line
export PLATFORM = asap7
export DESIGN_NAME ?= bby_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)bby_top.sdc

# RAM macros that bby_ram_sp tiles
MACROS = fakeram7_2048x39 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, slow and fast for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The coefficient sets give bby_csr and bby_src some 9,000 to 10,000 ports,
# more than their edges hold at the default pin spacing of two tracks
ifneq ($(filter bby_csr bby_src,$(DESIGN_NICKNAME)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The equivalence of bby_csr and bby_src is proved one submodule at a time, so
# their layout keeps the submodules that synthesis kept
ifneq ($(filter bby_csr bby_src,$(DESIGN_NICKNAME)),)
export OPENROAD_HIERARCHICAL = 1
endif

# Timing repair covers every failing endpoint
export TNS_END_PERCENT = 100

# Hold repair leaves 10 ps in hand, because routing took back up to 11 ps of
# the hold slack that repair had left at the macro pins of bby_cellmgr (BC)
export HOLD_SLACK_MARGIN = 10

# Resets are unbuffered until placement, so only data pins are timed before it
export PRE_FLOORPLAN_TCL = $(SYN_DIR)data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(SYN_DIR)data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SYN_DIR)data_pins_only.tcl
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)data_pins_only.tcl

# With the hierarchy kept, a submodule output that nothing reads keeps its
# driver, so that the port is not left undriven
ifneq ($(filter bby_csr bby_src,$(DESIGN_NICKNAME)),)
export PRE_FLOORPLAN_TCL = $(SYN_DIR)keep_port_drivers.tcl
endif

# Routing and slack at both corners
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
