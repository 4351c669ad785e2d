export PLATFORM    = asap7
export DESIGN_NAME = pds_$(UNIT)_shell

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
# The netlist comes from synthesis of the unit alone, so the flow's own synthesis only copies it.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(LAYOUT_DIR)/unit.sdc

# MACROS
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2

# The fake RAMs have no layout of their own, so the merge leaves their cells empty.
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOOR PLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# PINS
# Several units have 3,000 to 11,000 port bits on a small core, so the pins take every track
# of two layers in each direction.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# SIGN-OFF REPORTS
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl

# LOAD-STORE UNIT
# The 64 vector-memory columns stand in a bottom and a top row (vlsu_macros.tcl), and the logic
# fills the band of 420 um between them. The scheduler's pick spreads over the whole band and
# crosses it from side to side on the horizontal layers (vlsu_route.tcl).
ifeq ($(UNIT),vlsu)
export CORE_UTILIZATION =
export CORE_AREA            = 2 2 764.534 757.460
export DIE_AREA             = 0 0 766.534 759.460
export MACRO_PLACEMENT_TCL  = $(LAYOUT_DIR)/vlsu_macros.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/vlsu_route.tcl
endif
