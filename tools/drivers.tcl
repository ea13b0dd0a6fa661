# Cell drivers of a netlist
#   gatesyn tools/drivers.tcl NETLIST TOP OUT LIBERTY..

lassign $argv netlist top out
set libraries [lrange $argv 3 end]

# Read the netlist as written, without synthesis
read_liberty $libraries
read_verilog $netlist
link_design -as_written $top

# Sort the cells into registers (and macros), buffers (and inverters), ties and logic
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set control [dict create]
foreach pin [concat [all_registers -clock_pins] [all_registers -async_pins]] {
  dict set control [get_full_name $pin] 1
}
set kinds [dict create]
set inputs [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set pins {}
  set iterator [$cell pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[get_property $pin direction] eq "input" && ![dict exists $control [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  $iterator finish
  if {[dict exists $registers $name] || [get_property $cell is_macro] ||
      [get_property $cell is_memory]} {
    dict set kinds $name register
  } elseif {[llength $pins] == 0} {
    dict set kinds $name tie
  } elseif {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
    dict set kinds $name buffer
  } else {
    dict set kinds $name logic
  }
  dict set inputs $name $pins
}

# Name the driver of a pin, looking through buffers and inverters: a register or logic cell,
# <port>, <constant>, or <undriven> for a net without a driver
set found [dict create]
proc driver {pin} {
  global kinds inputs found
  set net [$pin net]
  if {$net eq "" || $net eq "NULL"} {
    return <undriven>
  }
  set key [get_full_name $net]
  if {[dict exists $found $key]} {
    return [dict get $found $key]
  }
  # Mark the net first, so that a loop of inverters ends as undriven
  dict set found $key <undriven>
  set result <undriven>
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {![$other is_driver]} {
      continue
    }
    if {[$other is_top_level_port]} {
      set result <port>
    } else {
      set name [get_full_name [$other instance]]
      switch [dict get $kinds $name] {
        tie {set result <constant>}
        buffer {set result [driver [lindex [dict get $inputs $name] 0]]}
        default {set result $name}
      }
    }
    break
  }
  $iterator finish
  dict set found $key $result
  return $result
}

# Write the registers and logic cells, one a line with the drivers of their data inputs
set file [open $out w]
set count 0
dict for {name kind} $kinds {
  if {$kind in {register logic}} {
    set drivers [lmap pin [dict get $inputs $name] {driver $pin}]
    puts $file [join [list cell $name $kind {*}$drivers] \t]
    incr count
  }
}
puts $file "end\t$count"
close $file
puts "drivers: $count registers and logic cells of $top written to $out"
