# One config for every unit. The make target sets DESIGN_NAME, SYNTH_NETLIST_FILES
# and WORK_HOME on the command line.
export PLATFORM = asap7
export DESIGN_NAME ?= csw_fetch
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
# Each block has its own SDC, which serves the block whole and its units.
ifneq ($(filter csw_ccl%,$(DESIGN_NAME)),)
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../csw_ccl.sdc)
else
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../csw_hist.sdc)
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Each macro has one timing view, so it serves both corners. The one-port RAM
# holds the run buffer of the CCL walk.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
ifneq ($(filter csw_ccl csw_ccl_walk,$(DESIGN_NAME)),)
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# Hold is repaired to a 20 ps margin, because routing takes back a few
# picoseconds of the margin that placement leaves.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The reset net is buffered by the layout, so it is timed with the other inputs.
export CSW_TIME_RESET = 1

# REGISTER FILE PLACEMENT (csw_private)
# The large csw_private holds one register file a lane. Left to the macro
# placer, the router left about 1,000 M4 spacing faults at their pin edges,
# with channels of 2 um and of 15 um alike, so they are placed on the same
# grid as those of csw_bins.
ifeq ($(DESIGN_NAME),csw_private)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))csw_bins_macros.tcl
export MACRO_ROWS_HALO_X = 3
endif

# REGISTER FILE PLACEMENT (csw_bins)
# Every signal pin of the register file sits on one long edge, between the
# ends of its M4 power rails. The two register files of a bin set face each
# other across a channel, where a set has two. Otherwise the two sets of a
# bank stand back to back with their pins outward.
ifeq ($(DESIGN_NAME),csw_bins)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))csw_bins_macros.tcl
export MACRO_ROWS_HALO_X = 3

# The second hold repair is skipped in csw_bins. With it, the 4-bank run left
# 19 router violations on M5 and V4 where the tie-low nets of the unused
# write data bits enter the register file pins. Without it, the 4-bank and
# the small runs met hold at both corners.
export POST_CTS_TCL =
endif

# MACRO PLACEMENT (CCL)
# The register files of the CCL units and of the whole block stand on the
# grid of csw_bins, and the run buffer RAMs to its left. The walk gets a lower
# utilization, because its core must be taller than the 166.6 um RAM.
ifneq ($(filter csw_ccl csw_ccl_walk csw_ccl_labels csw_ccl_stats,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))csw_ccl_macros.tcl
export MACRO_ROWS_HALO_X = 3
endif
ifeq ($(DESIGN_NAME),csw_ccl_walk)
export CORE_UTILIZATION = 25
endif

# The statistics unit gets the walk's utilization as well. At 40% its
# register file pins were left with router violations.
ifeq ($(DESIGN_NAME),csw_ccl_stats)
export CORE_UTILIZATION = 25
endif
