# Synthesis of one block
#   gatesyn tools/synth.tcl OUT_DIR TOP SOURCES SDC THREADS RESETS LIBERTY..

lassign $argv out top sources sdc threads resets
set libraries [lrange $argv 6 end]

# Read the cells and macros, with the platform's unused cells barred
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libraries
set_thread_count $threads

# Read the sources of the file list
set files {}
set includes {}
set list [open $sources]
foreach line [split [read $list] \n] {
  set line [string trim $line]
  if {[string match +incdir+* $line]} {
    lappend includes [string range $line 8 end]
  } elseif {$line ne ""} {
    lappend files $line
  }
}
close $list
set include_args {}
foreach dir $includes {
  lappend include_args -include $dir
}
read_rtl -top $top {*}$include_args {*}$files

set_design_rules -same_polarity
set_reset_inputs {*}$resets
read_sdc $sdc

# Aim at 1,983 ps, 100 ps inside the clock. Synthesis spends every spare ps on area, so
# without an aim each path ends a few ps short of the period whatever the RTL allows.
set_layout_estimate -figures {aim 0.952}

synthesize

# Reports and netlist
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage -flat > $out/cells.txt
write_netlist -flat -paths $out/$top.v
