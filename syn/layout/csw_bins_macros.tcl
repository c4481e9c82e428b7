set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
# A caller that places other macros first sets grid_master to the one macro
# kept for this grid and grid_left to the left edge of the grid in um. It may
# also cap the stripes in a channel with grid_channel_stripes, and choose the
# pairs back to back (1) or facing (0) with grid_back_to_back. With
# grid_column_pairs set, consecutive names are two rows of one column of a
# RAM wrapper, which share their write data, rather than two columns.
set names {}
foreach inst [$block getInsts] {
  set inst_master [$inst getMaster]
  if {[$inst_master isBlock] && (![info exists grid_master] || [$inst_master getName] eq $grid_master)} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
if {[info exists grid_column_pairs] && $grid_column_pairs} {
  set keyed {}
  foreach name $names {
    lappend keyed [list [regsub {g_row\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name {g_column[\2].g_row[\1]}] $name]
  }
  set names {}
  foreach item [lsort -dictionary -index 0 $keyed] {
    lappend names [lindex $item 1]
  }
}
set count [llength $names]
set master [[$block findInst [lindex $names 0]] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set core [$block getCoreArea]
set core_left [$core xMin]
if {[info exists grid_left]} {
  set core_left [expr {round($grid_left * $dbu)}]
}
set core_width [expr {[$core xMax] - $core_left}]

# TRACKS AND STRIPES
# M5 tracks run at 0.012 um plus a multiple of 0.048 um from the die origin.
# The platform grid has a pair of M5 stripes, 0.312 um wide, every 5.4 um
# from 0.24 um past the core edge. Every pin edge is kept about 2 um from them.
set pitch [expr {round(0.048 * $dbu)}]
set track_offset [expr {round(0.012 * $dbu)}]
set stripe_pitch [expr {round(5.4 * $dbu)}]
set stripe_start [expr {[$core xMin] + round(0.24 * $dbu)}]
set stripe_width [expr {round(0.312 * $dbu)}]
set back_gap [expr {round(0.5 * $dbu)}]

# PAIRS
# Consecutive names are the two files of one bin set where a set has two,
# the two bin sets of one bank where a set has one, and two neighbouring
# lanes in csw_private.
set pairs [expr {($count + 1) / 2}]
set columns [expr {int(ceil(sqrt($pairs)))}]
set rows [expr {($pairs + $columns - 1) / $columns}]
set row_pitch [expr {[$core dy] / $rows}]
set bank_pairs [expr {$count > 1 &&
  [regsub {g_set[^.]*\.} [lindex $names 0] {}] eq [regsub {g_set[^.]*\.} [lindex $names 1] {}]}]
if {[info exists grid_back_to_back]} {
  set bank_pairs $grid_back_to_back
}
set placements {}

if {!$bank_pairs} {
  # FACING PAIRS
  # The two files of a set share their write data and address pins, so they
  # face each other across one channel and those nets cross it on M4. The
  # files of two lanes of csw_private face each other as well, because back
  # to back they left spacing faults on M4 at the pin edges. The first is
  # mirrored with its pins to the right, the second has them to the left, and
  # neighbouring pairs stand back to back. A pin halfway between two M5 tracks
  # let the router take the one inside the macro, and the via it dropped there
  # shorted the M4 power rails. Each pin edge is therefore put 0.006 um inside
  # the nearest track beyond it, which is then the nearest to every pin.
  set track_clear [expr {round(0.006 * $dbu)}]
  set stripe_clear [expr {round(2.0 * $dbu)}]
  set pair_pitch [expr {($core_width / $columns / $stripe_pitch) * $stripe_pitch}]
  set channel_stripes [expr {($pair_pitch - 2 * $width - $back_gap - 2 * $stripe_clear - $stripe_width) / $stripe_pitch}]
  if {[info exists grid_channel_stripes] && $channel_stripes > $grid_channel_stripes} {
    set channel_stripes $grid_channel_stripes
  }
  set channel [expr {$channel_stripes * $stripe_pitch + 2 * $stripe_clear + $stripe_width}]
  set first_edge [expr {$core_left + $width + $back_gap}]
  set first_edge [expr {$first_edge + (($stripe_start - $stripe_clear - $first_edge) % $stripe_pitch)}]
  set last_edge [expr {$first_edge + ($columns - 1) * $pair_pitch + $channel}]
  set fits [expr {$channel_stripes >= 1 && $last_edge + $width <= [$core xMax]}]

  for {set pair 0} {$pair < $pairs} {incr pair} {
    set column [expr {$pair % $columns}]
    set left_edge [expr {$first_edge + $column * $pair_pitch}]
    set left_edge [expr {$left_edge + (($track_offset - $track_clear - $left_edge) % $pitch)}]
    set right_edge [expr {$first_edge + $column * $pair_pitch + $channel}]
    set right_edge [expr {$right_edge - (($right_edge - $track_offset - $track_clear) % $pitch)}]
    lappend placements [list $pair [expr {$left_edge - $width}] MY $right_edge R0]
  }
} else {
  # BACK-TO-BACK PAIRS
  # The two sets of a bank share no pins. Their files stand back to back with
  # the pins outward, each pin halfway between two M5 tracks. Facing each
  # other, they left spacing faults at the M5 track outside their pins.
  set stripe_clear [expr {round(2.568 * $dbu)}]
  set pair_width [expr {2 * $width + $back_gap + $pitch}]
  set column_pitch [expr {$core_width / $columns}]
  set fits [expr {$column_pitch >= $pair_width + 10 * $dbu}]

  for {set pair 0} {$pair < $pairs} {incr pair} {
    set column [expr {$pair % $columns}]
    set left [expr {$core_left + ($column * $column_pitch) + ($column_pitch - $pair_width) / 2}]
    set shift [expr {($left - [$core xMin] - $stripe_clear) % $stripe_pitch}]
    if {$shift > $stripe_pitch / 2} {
      set shift [expr {$shift - $stripe_pitch}]
    }
    set left [expr {$left - $shift}]
    set left [expr {$left - ($left % $pitch) + $pitch / 2}]
    set right [expr {$left + $width + $back_gap}]
    set right [expr {$right + ((-$right - $width) % $pitch)}]
    lappend placements [list $pair $left R0 $right MY]
  }
}

if {!$fits || $row_pitch < $height + 4 * $dbu} {
  puts "csw_bins macro grid of $columns by $rows pairs does not fit, left to the placer"
  return
}

# PLACEMENT
foreach placement $placements {
  lassign $placement pair first first_orientation second second_orientation
  set row [expr {$pair / $columns}]
  set bottom [expr {[$core yMin] + ($row * $row_pitch) + ($row_pitch - $height) / 2}]
  set bottom [expr {$bottom - ($bottom % $pitch)}]

  place_macro -macro_name [lindex $names [expr {2 * $pair}]] \
    -location [list [expr {double($first) / $dbu}] [expr {double($bottom) / $dbu}]] \
    -orientation $first_orientation
  if {2 * $pair + 1 < $count} {
    place_macro -macro_name [lindex $names [expr {2 * $pair + 1}]] \
      -location [list [expr {double($second) / $dbu}] [expr {double($bottom) / $dbu}]] \
      -orientation $second_orientation
  }
}

# Tells a caller that the grid was placed
set grid_placed 1
