# Sign-off figures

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
