# Vulpecula-TRG timing constraints (times in ps)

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

# Port delays, late and early
set_input_delay -clock clk -max 600 [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The detector, PPS and busy lines are asynchronous to clk_i and are taken only by
# two-flop synchronizers, so no arrival time can be required of them.
set_false_path -from [get_ports {trk_i[*] acd_lo_i[*] acd_hi_i[*] ext_i[*] pps_i fe_busy_i[*]}]

# rst_ni reaches only the reset synchronizer, which asserts at once and releases
# on clk_i, so the release is timed at the synchronizer's output instead.
set_false_path -from [get_ports rst_ni]
