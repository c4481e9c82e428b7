set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# RUN BUFFER
# The two one-port RAM banks of the walk share their address and write data,
# so they face each other across a channel at the left edge of the core, on
# the track and stripe rules of the register file grid. The register files
# take the grid to their right.
set rams {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeram7_2048x39"} {
    lappend rams [$inst getName]
  }
}
set rams [lsort -dictionary $rams]

set pitch [expr {round(0.048 * $dbu)}]
set track_offset [expr {round(0.012 * $dbu)}]
set track_clear [expr {round(0.006 * $dbu)}]
set stripe_pitch [expr {round(5.4 * $dbu)}]
set stripe_start [expr {[$core xMin] + round(0.24 * $dbu)}]
set stripe_width [expr {round(0.312 * $dbu)}]
set stripe_clear [expr {round(2.0 * $dbu)}]
set back_gap [expr {round(0.5 * $dbu)}]
set grid_gap [expr {round(5.0 * $dbu)}]
set grid_left_dbu [$core xMin]

if {[llength $rams] > 0} {
  set ram_master [[$block findInst [lindex $rams 0]] getMaster]
  set width [$ram_master getWidth]
  set height [$ram_master getHeight]
  if {$height + 4 * $dbu > [$core dy]} {
    error "core of [expr {double([$core dy]) / $dbu}] um is too low for the run buffer RAMs"
  }
  set channel [expr {2 * $stripe_pitch + 2 * $stripe_clear + $stripe_width}]
  set left_edge [expr {[$core xMin] + $width + $back_gap}]
  set left_edge [expr {$left_edge + (($stripe_start - $stripe_clear - $left_edge) % $stripe_pitch)}]
  set right_edge [expr {$left_edge + $channel}]
  set left_edge [expr {$left_edge + (($track_offset - $track_clear - $left_edge) % $pitch)}]
  set right_edge [expr {$right_edge - (($right_edge - $track_offset - $track_clear) % $pitch)}]
  set bottom [expr {[$core yMin] + ([$core dy] - $height) / 2}]
  set bottom [expr {$bottom - ($bottom % $pitch)}]

  place_macro -macro_name [lindex $rams 0] \
    -location [list [expr {double($left_edge - $width) / $dbu}] [expr {double($bottom) / $dbu}]] \
    -orientation MY
  if {[llength $rams] > 1} {
    place_macro -macro_name [lindex $rams 1] \
      -location [list [expr {double($right_edge) / $dbu}] [expr {double($bottom) / $dbu}]] \
      -orientation R0
  }
  set grid_left_dbu [expr {$right_edge + $width + $grid_gap}]
}

# REGISTER FILES
# A channel is kept to two stripes, as in csw_ccl_labels, which routed clean.
# The walk's four pairs got channels of eight stripes, and the router left
# violations on V4 and M5 at the pin edges.
set grid_master fakeregfile_128x64
set grid_channel_stripes 2

# The statistics records span six columns of register files. Paired by
# columns of one row, whose write data differ, the unit left about 5,900
# router violations at the pin edges. Two rows of one column share every
# input pin, so they face each other as the files of a csw_bins set do.
set grid_column_pairs 1

# The walk's pairs stand back to back, each pin halfway between two M5
# tracks. Facing, they left about 50 router violations at the pins beside
# the register file's own M4 power rails, with channels of two and of eight
# stripes. The label unit routed clean facing, and the statistics unit and
# the whole block left fewer violations facing than back to back.
if {[$block getName] eq "csw_ccl_walk"} {
  set grid_back_to_back 1
}

# The statistics records use nearly every pin of their register files, so
# the statistics unit and the whole block keep V4 vias off the pin edges.
if {[$block getName] in {csw_ccl_stats csw_ccl}} {
  set grid_pin_keepout 0.03
}
set grid_left [expr {double($grid_left_dbu) / $dbu}]
source [file join [file dirname [info script]] csw_bins_macros.tcl]

# PIN EDGE VIA KEEP-OUT
# With every record bit in use, the router dropped its V4 vias on the first
# M5 track outside the pin edges, next to those of the neighbouring pins,
# and left cut spacing and M5 end-of-line faults there. A V4 obstruction
# over the pins and grid_pin_keepout um beyond them makes it leave each pin
# on M4 and drop the via further out.
if {[info exists grid_pin_keepout] && [info exists grid_placed]} {
  set via_layer [[ord::get_db_tech] findLayer V4]
  set pin_depth [expr {round(0.024 * $dbu)}]
  set keepout [expr {round($grid_pin_keepout * $dbu)}]
  foreach name $names {
    set inst [$block findInst $name]
    set box [$inst getBBox]
    if {[$inst getOrient] eq "MY"} {
      set left [expr {[$box xMax] - $pin_depth}]
      set right [expr {[$box xMax] + $keepout}]
    } else {
      set left [expr {[$box xMin] - $keepout}]
      set right [expr {[$box xMin] + $pin_depth}]
    }
    odb::dbObstruction_create $block $via_layer $left [$box yMin] $right [$box yMax]
  }
}
