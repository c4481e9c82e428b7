set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
set count [llength $names]
set master [[$block findInst [lindex $names 0]] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set core [$block getCoreArea]

# TRACKS AND STRIPES
# M5 tracks run at 0.012 um plus a multiple of 0.048 um from the die origin.
# A pin halfway between two tracks let the router take the one inside the
# macro, and the via it dropped there shorted the M4 power rails. Each pin
# edge is therefore put 0.006 um inside the nearest track beyond it, which
# is then the nearest to every pin. The platform grid has a pair of M5
# stripes, 0.312 um wide, every 5.4 um from 0.24 um past the core edge, and
# every pin edge is kept 2 um from them.
set pitch [expr {round(0.048 * $dbu)}]
set track_offset [expr {round(0.012 * $dbu)}]
set track_clear [expr {round(0.006 * $dbu)}]
set stripe_pitch [expr {round(5.4 * $dbu)}]
set stripe_start [expr {[$core xMin] + round(0.24 * $dbu)}]
set stripe_width [expr {round(0.312 * $dbu)}]
set stripe_clear [expr {round(2.0 * $dbu)}]
set back_gap [expr {round(0.5 * $dbu)}]

# GRID OF FACING PAIRS
# Consecutive names are the two register files of one bin set, which share
# their write and read address pins, so each pair faces one channel: the
# first is mirrored with its pins to the right, the second has them to the
# left. Neighbouring pairs stand back to back.
set pairs [expr {($count + 1) / 2}]
set columns [expr {int(ceil(sqrt($pairs)))}]
set rows [expr {($pairs + $columns - 1) / $columns}]
set pair_pitch [expr {([$core dx] / $columns / $stripe_pitch) * $stripe_pitch}]
set channel_stripes [expr {($pair_pitch - 2 * $width - $back_gap - 2 * $stripe_clear - $stripe_width) / $stripe_pitch}]
set channel [expr {$channel_stripes * $stripe_pitch + 2 * $stripe_clear + $stripe_width}]
set row_pitch [expr {[$core dy] / $rows}]

set first_edge [expr {[$core xMin] + $width + $back_gap}]
set first_edge [expr {$first_edge + (($stripe_start - $stripe_clear - $first_edge) % $stripe_pitch)}]
set last_edge [expr {$first_edge + ($columns - 1) * $pair_pitch + $channel}]
if {$channel_stripes < 1 || $last_edge + $width > [$core xMax] || $row_pitch < $height + 4 * $dbu} {
  puts "csw_bins macro grid of $columns by $rows pairs does not fit, left to the placer"
  return
}

# PLACEMENT
for {set pair 0} {$pair < $pairs} {incr pair} {
  set column [expr {$pair % $columns}]
  set row [expr {$pair / $columns}]

  set left_edge [expr {$first_edge + $column * $pair_pitch}]
  set left_edge [expr {$left_edge + (($track_offset - $track_clear - $left_edge) % $pitch)}]
  set right_edge [expr {$first_edge + $column * $pair_pitch + $channel}]
  set right_edge [expr {$right_edge - (($right_edge - $track_offset - $track_clear) % $pitch)}]

  set bottom [expr {[$core yMin] + ($row * $row_pitch) + ($row_pitch - $height) / 2}]
  set bottom [expr {$bottom - ($bottom % $pitch)}]

  place_macro -macro_name [lindex $names [expr {2 * $pair}]] \
    -location [list [expr {double($left_edge - $width) / $dbu}] [expr {double($bottom) / $dbu}]] -orientation MY
  if {2 * $pair + 1 < $count} {
    place_macro -macro_name [lindex $names [expr {2 * $pair + 1}]] \
      -location [list [expr {double($right_edge) / $dbu}] [expr {double($bottom) / $dbu}]] -orientation R0
  }
}
