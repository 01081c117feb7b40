export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_TOP)

# netlist from the project's own synthesis step
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/constraint.sdc

# SRAM macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*

# The steps work at the slow corner and the reports cover both. The macros have a single Liberty view, which
# stands for both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# ysr_pd has 16,888 port bits, and the macros of its coefficient store line two of its edges, so its pins go
# on every track. The macros are placed by bank and column. Hold is repaired 20 ps past zero, because at 10 ps
# the feedthroughs from job_ctx to the ctx fields of both beats missed hold at BC by 3 ps after extraction.
ifeq ($(LAYOUT_TOP),ysr_pd)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/ysr_pd_macros.tcl
export HOLD_SLACK_MARGIN = 20
endif

# ysr_jacobi has 27,726 port bits, set by its 64 store banks rather than its lanes. At the default utilization
# its die edge holds far fewer places at every second track, so its pins go on every track of a die at 30%.
ifeq ($(LAYOUT_TOP),ysr_jacobi)
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# ysr_eigensolver missed hold at WC by 1.1 ps with the 10 ps margin, on an input into the Gram write data
# register of the store, so its hold is repaired 20 ps past zero like that of ysr_pd.
ifeq ($(LAYOUT_TOP),ysr_eigensolver)
export HOLD_SLACK_MARGIN = 20
endif

# hold is repaired 10 ps past zero to cover the step from estimated to extracted wires
export HOLD_SLACK_MARGIN ?= 10

# sign-off figures for pnr/check_layout.py
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
