# Rate monitor register files

namespace eval vt_mon_macros {
  variable banks 3
  variable columns 4

  # Find the register files by bank and column
  proc find {block} {
    variable banks
    variable columns
    set macros [dict create]
    set pattern {^gen_bank\\?\[(\d+)\\?\]\.u_ram\.gen_macro\.gen_column\\?\[(\d+)\\?\]\.gen_rf128\.u_macro$}
    foreach inst [$block getInsts] {
      if {![[$inst getMaster] isBlock]} {
        continue
      }
      set name [$inst getName]
      if {![regexp $pattern $name -> bank column] || $bank >= $banks || $column >= $columns} {
        error "vt_mon_macros: no place for macro $name"
      }
      dict set macros $bank $column $inst
    }
    for {set bank 0} {$bank < $banks} {incr bank} {
      for {set column 0} {$column < $columns} {incr column} {
        if {![dict exists $macros $bank $column]} {
          error "vt_mon_macros: register file of bank $bank, column $column is missing"
        }
      }
    }
    return $macros
  }

  # Put a macro at x y (dbu) or just above and right of it, with the centres of
  # its pins on M4 tracks and halfway between M5 tracks. Each pin is then reached
  # by an M4 wire from outside. Pins under an M5 track got a via on the pin, whose
  # added metal ran into the macro's blockage or power straps.
  proc place_on_tracks {block inst x y orient} {
    set tech [ord::get_db_tech]
    lassign [[$block findTrackGrid [$tech findLayer M5]] getGridX] track_x next_x
    lassign [[$block findTrackGrid [$tech findLayer M4]] getGridY] track_y next_y
    set micron [expr {1.0 / [$tech getDbUnitsPerMicron]}]
    place_macro -macro_name [$inst getName] -orientation $orient -exact \
      -location [list [expr {$x * $micron}] [expr {$y * $micron}]]
    foreach iterm [$inst getITerms] {
      if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
        set pin [$iterm getBBox]
        break
      }
    }
    set pitch [expr {$next_x - $track_x}]
    set shift_x [expr {($track_x + $pitch / 2 - ([$pin xMin] + [$pin xMax]) / 2) % $pitch}]
    set shift_y [expr {($track_y - ([$pin yMin] + [$pin yMax]) / 2) % ($next_y - $track_y)}]
    $inst setPlacementStatus PLACED
    place_macro -macro_name [$inst getName] -orientation $orient -exact \
      -location [list [expr {($x + $shift_x) * $micron}] [expr {($y + $shift_y) * $micron}]]
    $inst setPlacementStatus LOCKED
  }

  # Tell whether an edge at x (dbu) is 1.5 um or more clear of the M5 power
  # stripes, so that their vias to the macro's straps stay away from the pins. The
  # platform grid runs them over the macros in pairs 0.31 um wide and 5.4 um
  # apart, the first stripe centred 0.3 um past the core edge.
  proc clear_of_stripes {core x} {
    set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
    set phase [expr {($x - [$core xMin] - round(0.396 * $dbu)) % round(5.4 * $dbu)}]
    set clearance [expr {round((1.5 + 0.156) * $dbu)}]
    expr {$phase >= $clearance && $phase <= round(5.4 * $dbu) - $clearance}
  }

  # Place the banks as rows of two back-to-back pairs, columns 0 and 1 on the
  # left and 2 and 3 on the right, so that each pin edge faces its own channel of
  # cells. The pairs divide the core evenly across, the banks evenly up.
  proc place {} {
    variable banks
    set block [ord::get_db_block]
    set core [$block getCoreArea]
    set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
    set macros [find $block]
    set master [[dict get $macros 0 0] getMaster]
    set pair [expr {2 * [$master getWidth] + round(0.1 * $dbu)}]
    set channel [expr {([$core dx] - 2 * $pair) / 3}]
    set gap [expr {([$core dy] - $banks * [$master getHeight]) / ($banks + 1)}]
    for {set bank 0} {$bank < $banks} {incr bank} {
      set y [expr {[$core yMin] + $gap + $bank * ([$master getHeight] + $gap)}]
      for {set side 0} {$side < 2} {incr side} {
        set x [expr {[$core xMin] + $channel + $side * ($pair + $channel)}]
        while {![clear_of_stripes $core $x] || ![clear_of_stripes $core [expr {$x + $pair}]]} {
          incr x [expr {round(0.01 * $dbu)}]
        }
        set left [dict get $macros $bank [expr {2 * $side}]]
        set right [dict get $macros $bank [expr {2 * $side + 1}]]
        place_on_tracks $block $left $x $y R0
        # Keep the two macros of a pair 20 nm or more apart, because the router
        # counts their M1 to M3 blockages as metal, with spacing rules between them
        place_on_tracks $block $right [expr {[[$left getBBox] xMax] + round(0.02 * $dbu)}] $y MY
      }
    }
  }
}

vt_mon_macros::place
