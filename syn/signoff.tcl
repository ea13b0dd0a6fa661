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
    window {Window (ps)} "capture window"
    equivalence {Equivalence} "equivalence"
  }
  set format "%-10s %8s %11s %14s %13s %10s %6s %10s %15s %12s"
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

# Capture window of the calorimeter queue's write pointer at each corner, as offsets
# from the clk_i edge at the pins. An earlier write edge is surely captured on that
# edge and a later one surely not. The start takes the latest pointer arrival against
# the earliest clk_i insertion delay and the setup, the end the earliest arrival
# against the latest insertion delay and the hold. The uncertainty of the constraints
# is left out, so these are the figures of the layout as timed.
set write_pointer [get_cells -quiet {u_cal.u_queue.wr_gray_q* u_queue.wr_gray_q*}]
set write_capture [get_cells -quiet \
  {u_cal.u_queue.u_wr_gray_sync.capture_q* u_queue.u_wr_gray_sync.capture_q*}]
set window_report $::env(REPORTS_DIR)/window.rpt
file delete -force $window_report
if {[llength [get_clocks -quiet cal_clk]] == 0} {
  puts $summary "capture window: none (no calorimeter clock)"
} elseif {[llength $write_pointer] == 0 || [llength $write_capture] == 0} {
  puts "signoff: the write pointer or its synchronizer was not found"
} else {
  set window_start {}
  set window_end {}
  foreach corner $::env(CORNERS) {
    # Insertion delay of cal_clk at each pointer flop, early and late
    set launch [dict create]
    foreach end [find_timing_paths -corner $corner -to $write_pointer -path_delay min_max \
      -group_path_count 1000 -endpoint_path_count 1] {
      set flop [get_full_name [[[$end vertex] pin] instance]]
      dict set launch $flop [$end min_max] [expr {[$end target_clk_delay] * 1e12}]
    }

    # Pointer paths into the first synchronizer flops
    set found 0
    set complete 1
    set delays {max {} min {}}
    set insertions {cal_clk {} clk {}}
    set start_offsets {}
    set end_offsets {}
    foreach end [find_timing_paths -corner $corner -from $write_pointer -to $write_capture \
      -path_delay min_max -group_path_count 1000 -endpoint_path_count 4] {
      set side [$end min_max]
      set flop [get_full_name [[[[$end path] start_path] pin] instance]]
      set arrival [expr {[$end data_arrival_time] * 1e12}]
      set capture [expr {[$end target_clk_delay] * 1e12}]
      set margin [expr {[$end margin] * 1e12}]
      dict lappend insertions clk $capture
      if {$side eq "max"} {
        lappend start_offsets [expr {$capture - $margin - $arrival}]
      } else {
        lappend end_offsets [expr {$capture + $margin - $arrival}]
      }
      incr found

      # A late arrival starts from the late insertion delay, an early one from the early
      set timing [expr {$side eq "max" ? "min" : "max"}]
      if {[dict exists $launch $flop $timing]} {
        set insertion [dict get $launch $flop $timing]
        dict lappend delays $side [expr {$arrival - $insertion}]
        dict lappend insertions cal_clk $insertion
      } else {
        puts "signoff: no insertion delay found for $flop at $corner"
        set complete 0
      }
    }
    if {[llength $start_offsets] == 0 || [llength $end_offsets] == 0} {
      puts "signoff: no write pointer path at $corner"
      continue
    }
    set start [tcl::mathfunc::min {*}$start_offsets]
    set end [tcl::mathfunc::max {*}$end_offsets]
    lappend window_start $start
    lappend window_end $end
    puts $summary [format "%s capture window: from %.1f to %.1f ps" $corner $start $end]

    # Leave the delay and insertion lines out, so failing the block, when a pointer
    # flop's own insertion delay was not found
    if {$complete} {
      puts $summary [format "%s write pointer delay: %.1f ps max, %.1f ps min" $corner \
        [tcl::mathfunc::max {*}[dict get $delays max]] \
        [tcl::mathfunc::min {*}[dict get $delays min]]]
      foreach clock {cal_clk clk} {
        set values [dict get $insertions $clock]
        puts $summary [format "%s %s insertion delay: %.1f to %.1f ps" $corner $clock \
          [tcl::mathfunc::min {*}$values] [tcl::mathfunc::max {*}$values]]
      }
    }

    # Keep the paths and the latency of both trees
    set channel [open $window_report a]
    puts $channel "Corner $corner, $found write pointer paths"
    close $channel
    report_checks -corner $corner -from $write_pointer -to $write_capture \
      -path_delay min_max -group_path_count 1000 -endpoint_path_count 1 \
      -format full_clock_expanded -digits 1 >> $window_report
    report_clock_latency -corner $corner -digits 1 >> $window_report
  }
  if {[llength $window_start] == [llength $::env(CORNERS)]} {
    puts $summary [format "capture window: %.1f..%.1f ps" \
      [tcl::mathfunc::min {*}$window_start] [tcl::mathfunc::max {*}$window_end]]
  }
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
