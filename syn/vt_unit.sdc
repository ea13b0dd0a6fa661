# Unit timing constraints (times in ps)

# Clock, 480 MHz
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold is checked between registers on the same clock edge, where the period jitter
# that the setup margin covers cancels out. Hold keeps 10 ps for the skew that the
# extracted clock tree does not show.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Calorimeter clock of the calorimeter unit, 125 MHz as at the top level
set cal_unit [expr {[llength [get_ports -quiet cal_clk_i]] > 0}]
if {$cal_unit} {
  set cal_period 8000
  create_clock -name cal_clk -period $cal_period [get_ports cal_clk_i]
  set_clock_uncertainty -setup 50 [get_clocks cal_clk]
  set_clock_uncertainty -hold 10 [get_clocks cal_clk]
}

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Sort the inputs by clock
set trigger_inputs {}
set cal_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[string match cal_* [get_full_name $port]]} {
    lappend cal_inputs $port
  } else {
    lappend trigger_inputs $port
  }
}

# Port delays, late and early, as at the top level
set_input_delay -clock clk -max 600 $trigger_inputs
set_input_delay -clock clk -min 20 $trigger_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The channel lines of the input unit are the raw detector lines, which are taken
# only by two-flop synchronizers, so they carry no arrival time.
set raw_lines [get_ports -quiet {line_i[*]}]
if {[llength $raw_lines] > 0} {
  set_false_path -from $raw_lines
}

# The SpaceWire receive lines are asynchronous too and taken only by synchronizers
set spw_lines [get_ports -quiet {spw_d_i spw_s_i}]
if {[llength $spw_lines] > 0} {
  set_false_path -from $spw_lines
}

# Calorimeter ports and queue crossings, as at the top level
if {$cal_unit} {
  set_input_delay -clock cal_clk -max 600 $cal_inputs
  set_input_delay -clock cal_clk -min 20 $cal_inputs

  # async_rst_ni and cal_rst_ni reach only the asynchronous inputs of the queue's reset
  # synchronizers, whose release is timed at their outputs.
  set_false_path -from [get_ports {async_rst_ni cal_rst_ni}] \
    -to [get_cells u_queue.u_*_rst_sync.release_q*]

  # Queue crossings, with the limits and reasons of the top level. The clocks are not
  # put in asynchronous groups, which would drop these limits.
  foreach {from to} {cal_clk clk clk cal_clk} {
    set_clock_uncertainty -setup 10 -from [get_clocks $from] -to [get_clocks $to]
    set_clock_uncertainty -hold 10 -from [get_clocks $from] -to [get_clocks $to]
  }

  # Write pointer within the capture window, with both insertion delays
  set write_pointer [get_cells u_queue.wr_gray_q*]
  set write_capture [get_cells u_queue.u_wr_gray_sync.capture_q*]
  set capture_window 350
  set_max_delay $capture_window -from $write_pointer -to $write_capture
  set_min_delay 0 -from $write_pointer -to $write_capture

  # Read pointer bits one clk_i period apart at most
  set read_pointer [get_cells u_queue.rd_gray_q*]
  set read_capture [get_cells u_queue.u_rd_gray_sync.capture_q*]
  set_max_delay $clock_period -ignore_clock_latency -from $read_pointer -to $read_capture
  set_min_delay 0 -ignore_clock_latency -from $read_pointer -to $read_capture

  # Slots within one clk_i period
  set slots [get_cells u_queue.mem_q*]
  set_max_delay $clock_period -from $slots -to [get_clocks clk]
  set_min_delay 0 -ignore_clock_latency -from $slots -to [get_clocks clk]
}
