# Sign-off figures

# Print the table of every block when run outside the flow
#   tclsh syn/signoff.tcl PNR_DIR BLOCK..
if {[info commands ord::get_db_block] eq ""} {
  lassign $argv folder
  set columns {
    cells {Cells} "cells"
    area {Area (um2)} "cell area"
    setup {WC setup (ps)} "WC setup worst slack"
    hold {BC hold (ps)} "BC hold worst slack"
    open {Open nets} "nets without wires"
    drc {DRC} "router violations"
    crossings {Crossings} "crossing paths"
    equivalence {Equivalence} "equivalence"
  }
  set format "%-10s %8s %11s %14s %13s %10s %6s %10s %12s"
  set header [list Block]
  foreach {key title label} $columns {
    lappend header $title
  }
  puts [format $format {*}$header]
  set missing 0
  foreach block [lrange $argv 1 end] {
    set figures [dict create]
    set path [file join $folder $block summary.txt]
    if {[file exists $path]} {
      set file [open $path]
      foreach line [split [read $file] \n] {
        if {[regexp {^([^:]+): ([^ ]+)} $line -> label value]} {
          dict set figures $label $value
        }
      }
      close $file
    }
    set row [list $block]
    foreach {key title label} $columns {
      if {[dict exists $figures $label]} {
        lappend row [dict get $figures $label]
      } else {
        lappend row missing
        incr missing
      }
    }
    puts [format $format {*}$row]
  }
  if {$missing > 0} {
    puts "signoff: $missing figures missing"
    exit 1
  }
  exit 0
}

set summary [open $::env(REPORTS_DIR)/signoff.txt w]

# Slack by corner, in ps
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    puts $summary [format "%s %s worst slack: %.1f ps" $corner $check $worst]
    puts $summary [format "%s %s total negative slack: %.1f ps" $corner $check $total]
  }
}

# Check that every path between two clocks ends at a delay limit, and that each direction
# has such paths. A crossing that the constraints miss would be timed as an ordinary path
# between unrelated edges, or not at all under clock groups.
set clocks [all_clocks]
set crossings {}
file delete -force $::env(REPORTS_DIR)/crossings.rpt
set failed 0
foreach from $clocks {
  foreach to $clocks {
    if {$from eq $to} {
      continue
    }
    set limited 0
    foreach end [find_timing_paths -from $from -to $to -path_delay max \
      -group_path_count 100000 -endpoint_path_count 1] {
      if {[$end is_path_delay] && abs([$end data_required_time]) < 1e-6} {
        incr limited
      } else {
        puts "signoff: crossing to [get_full_name [[$end vertex] pin]] has no delay limit"
        incr failed
      }
    }
    if {$limited == 0} {
      puts "signoff: no limited crossing from [get_name $from] to [get_name $to]"
      incr failed
    }
    lappend crossings "$limited from [get_name $from] to [get_name $to]"
    report_checks -from $from -to $to -path_delay min_max -group_path_count 100000 \
      -endpoint_path_count 1 -format end >> $::env(REPORTS_DIR)/crossings.rpt
  }
}
if {[llength $clocks] < 2} {
  puts $summary "crossing paths: none (one clock)"
} elseif {$failed} {
  puts $summary "crossing paths: FAILED ([join $crossings {, }])"
} else {
  puts $summary "crossing paths: limited ([join $crossings {, }])"
}

# Count the routed signal nets and those without wires
set routed 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open
  } else {
    incr routed
  }
}
puts $summary "routed nets: $routed"
puts $summary "nets without wires: $open"

# Count the router's violations
set violations 0
set drc [open $::env(REPORTS_DIR)/5_route_drc.rpt]
while {[gets $drc line] >= 0} {
  if {[string match "violation type*" $line]} {
    incr violations
  }
}
close $drc
puts $summary "router violations: $violations"

# Count the cells and their area
set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set unit [[ord::get_db_tech] getDbUnitsPerMicron]
puts $summary [format "cells: %d" $cells]
puts $summary [format "cell area: %.1f um2" [expr {$area / $unit / $unit}]]
close $summary
