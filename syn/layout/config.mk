# One config for every unit. The make target sets DESIGN_NAME, SYNTH_NETLIST_FILES
# and WORK_HOME on the command line.
export PLATFORM = asap7
export DESIGN_NAME ?= csw_fetch
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../csw_hist.sdc)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The register file has one timing view, so it serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# Hold is repaired to a 20 ps margin, because routing takes back a few
# picoseconds of the margin that placement leaves.
export HOLD_SLACK_MARGIN = 20

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The reset net is buffered by the layout, so it is timed with the other inputs.
export CSW_TIME_RESET = 1

# REGISTER FILE PLACEMENT (csw_bins)
# Every signal pin of the register file sits on one long edge, between the
# ends of its M4 power rails. Left to the macro placer, some pin edges faced
# the back of a neighbour across a channel of under 3 um, and the router
# could not reach those pins without spacing faults. We place the register
# files of each bank back to back instead, pin edges outward, in a grid that
# leaves wide channels. Each pin lies on an M4 track and halfway between two
# M5 tracks. With the pins on M5 tracks the router stacked a via in every pin
# of an edge onto the same M5 track, which left more faults than before.
# The platform grid runs a pair of M5 stripes every 5.4 um, from 0.3 um past
# the core edge. A pin edge 0.08 um from a stripe left most of the remaining
# faults, so each pair is shifted to put both pin edges 2 um from the stripes.
ifeq ($(DESIGN_NAME),csw_bins)
export MACRO_PLACEMENT_TCL = $(WORK_HOME)/csw_bins_macros.tcl
export MACRO_ROWS_HALO_X = 3
define CSW_BINS_MACROS
set block [ord::get_db_block]
set dbu [$$block getDbUnitsPerMicron]
set names {}
foreach inst [$$block getInsts] {
  if {[[$$inst getMaster] isBlock]} {
    lappend names [$$inst getName]
  }
}
set names [lsort -dictionary $$names]
set count [llength $$names]
set master [[$$block findInst [lindex $$names 0]] getMaster]
set width [$$master getWidth]
set height [$$master getHeight]
set core [$$block getCoreArea]

# pitch of the M5 and M4 tracks, and the x offsets that put a pin halfway between M5 tracks
set pitch [expr {round(0.048 * $$dbu)}]
set plain_offset [expr {round(0.024 * $$dbu)}]
set mirror_offset [expr {round(0.040 * $$dbu)}]
set back_gap [expr {round(0.5 * $$dbu)}]
set stripe_pitch [expr {round(5.4 * $$dbu)}]
set stripe_clear [expr {round(2.568 * $$dbu)}]

set pairs [expr {($$count + 1) / 2}]
set columns [expr {int(ceil(sqrt($$pairs)))}]
set rows [expr {($$pairs + $$columns - 1) / $$columns}]
set pair_width [expr {2 * $$width + $$back_gap + $$pitch}]
set column_pitch [expr {[$$core dx] / $$columns}]
set row_pitch [expr {[$$core dy] / $$rows}]
if {$$column_pitch < $$pair_width + 10 * $$dbu || $$row_pitch < $$height + 4 * $$dbu} {
  puts "csw_bins macro grid of $$columns by $$rows pairs does not fit, left to the placer"
} else {
  for {set pair 0} {$$pair < $$pairs} {incr pair} {
    set column [expr {$$pair % $$columns}]
    set row [expr {$$pair / $$columns}]
    set left [expr {[$$core xMin] + ($$column * $$column_pitch) + ($$column_pitch - $$pair_width) / 2}]
    set shift [expr {($$left - [$$core xMin] - $$stripe_clear) % $$stripe_pitch}]
    if {$$shift > $$stripe_pitch / 2} {
      set shift [expr {$$shift - $$stripe_pitch}]
    }
    set left [expr {$$left - $$shift}]
    set left [expr {$$left - ($$left % $$pitch) + $$plain_offset}]
    set bottom [expr {[$$core yMin] + ($$row * $$row_pitch) + ($$row_pitch - $$height) / 2}]
    set bottom [expr {$$bottom - ($$bottom % $$pitch)}]
    set right [expr {$$left + $$width + $$back_gap}]
    set right [expr {$$right + (($$mirror_offset - ($$right % $$pitch) + $$pitch) % $$pitch)}]
    place_macro -macro_name [lindex $$names [expr {2 * $$pair}]] \
      -location [list [expr {double($$left) / $$dbu}] [expr {double($$bottom) / $$dbu}]] -orientation R0
    if {2 * $$pair + 1 < $$count} {
      place_macro -macro_name [lindex $$names [expr {2 * $$pair + 1}]] \
        -location [list [expr {double($$right) / $$dbu}] [expr {double($$bottom) / $$dbu}]] -orientation MY
    }
  }
}
endef
$(file >$(WORK_HOME)/csw_bins_macros.tcl,$(CSW_BINS_MACROS))
endif
