CM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CM_PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

# The UL16 build and the TRX16 downlink set are laid out one unit at a time, with the unit named
# by PNR_UNIT and its build (ul16 or trx16) by PNR_BUILD.
PNR_UNIT ?= cm_top
PNR_BUILD ?= ul16

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)_$(PNR_BUILD)

# DESIGN
# The netlist comes from synthesis at the sizes of PNR_BUILD. The sources are named for completeness only.
export VERILOG_FILES = $(addprefix $(CM_ROOT)/,$(shell grep -v '^ *$$' $(CM_ROOT)/rtl/cm_top.f))
export SDC_FILE = $(CM_ROOT)/syn/cm_top.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# The RAM wrappers pick these for the UL16 build (elastic buffer, egress buffer, covariance
# banks, tracking RAMs) and the TRX16 set, where the DL egress playout buffer takes nine
# fakeregfile_128x64. The tracking transform takes six fakeram7_64x256 for its V store and Rn
# buffer and 26 fakeram_32x46 for its T buffer. The DL ingress buffer, weight store and MAC array
# of TRX16 are flops. The macros have one Liberty corner only.
CM_MACROS = fakeram7_64x256 fakeram_32x46 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(CM_MACROS),$(CM_PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CM_MACROS),$(CM_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The DL egress has nine playout macros for 4,000 cells and the UL egress three for 5,000, and the
# router could not reach the pins of the macros that the placer had turned over. They are placed
# unturned by syn/macro_columns.tcl.
CM_MACRO_PLACEMENT_cm_dl_egress = $(CM_ROOT)/syn/macro_columns.tcl
CM_MACRO_PLACEMENT_cm_egress = $(CM_ROOT)/syn/macro_columns.tcl
export MACRO_PLACEMENT_TCL = $(CM_MACRO_PLACEMENT_$(PNR_UNIT))

# FLOORPLAN
# Pins take every track, because the wide buses of the unit ports outnumber the slots of
# every second track on the smaller dies. The eigenvector processor has 9,000 port bits
# for 42,000 cells, so it gets a larger die. The Jacobi processor gets room for some 60,000 hold
# buffers on its input paths, and the two egress units room for their columns of macros. The
# tracking transform gets room for the hold buffers and write-back registers behind its row-read
# inputs, which the global router could not clear at 45% once the accumulator groups had moved the
# placement.
CM_UTILIZATION_cm_eigvec_proc = 30
CM_UTILIZATION_cm_track = 40
CM_UTILIZATION_cm_jacobi_proc = 35
CM_UTILIZATION_cm_dl_egress = 30
CM_UTILIZATION_cm_egress = 18
export CORE_UTILIZATION = $(or $(CM_UTILIZATION_$(PNR_UNIT)),45)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# TIMING REPAIR
# A small hold margin keeps the fast corner positive after routing changes the wires.
export HOLD_SLACK_MARGIN = 20

# HOOKS
export PRE_FLOORPLAN_TCL = $(CM_ROOT)/syn/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(CM_ROOT)/syn/reset_timed.tcl
export POST_CTS_TCL = $(CM_ROOT)/syn/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(CM_ROOT)/syn/report_corners.tcl
