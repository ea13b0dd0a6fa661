# Unit timing constraints (times in ps)

# Clock, 480 MHz
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold is checked between registers on the same clock edge, where the period jitter
# that the setup margin covers cancels out. Hold keeps 10 ps for the skew that the
# extracted clock tree does not show.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Port delays, late and early, as at the top level
set_input_delay -clock clk -max 600 [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The channel lines of the input unit are the raw detector lines, which are taken
# only by two-flop synchronizers, so they carry no arrival time.
set raw_lines [get_ports -quiet {line_i[*]}]
if {[llength $raw_lines] > 0} {
  set_false_path -from $raw_lines
}
