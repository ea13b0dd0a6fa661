# Vulpecula-TRG timing constraints (times in ps)

# Clock, 480 MHz
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold is checked between registers on the same clock edge, where the period jitter
# that the setup margin covers cancels out. Hold keeps 10 ps for the skew that the
# extracted clock tree does not show.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Calorimeter clock, 125 MHz, the fastest that the digitizer may run
set cal_period 8000
create_clock -name cal_clk -period $cal_period [get_ports cal_clk_i]
set_clock_uncertainty -setup 50 [get_clocks cal_clk]
set_clock_uncertainty -hold 10 [get_clocks cal_clk]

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

# Port delays, late and early
set_input_delay -clock clk -max 600 $trigger_inputs
set_input_delay -clock clk -min 20 $trigger_inputs
set_input_delay -clock cal_clk -max 600 $cal_inputs
set_input_delay -clock cal_clk -min 20 $cal_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The detector, PPS, busy and SpaceWire receive lines are asynchronous to clk_i and are
# taken only by two-flop synchronizers, so no arrival time can be required of them.
set_false_path -from [get_ports {trk_i[*] acd_lo_i[*] acd_hi_i[*] ext_i[*] pps_i fe_busy_i[*]}]
set_false_path -from [get_ports {spw_d_i spw_s_i}]

# rst_ni and cal_rst_ni reach only the asynchronous inputs of reset synchronizers, which
# assert at once and release on their own clock, so the release is timed at their outputs.
set_false_path -from [get_ports {rst_ni cal_rst_ni}] \
  -to [get_cells {u_rst_sync.release_q* u_cal.u_queue.u_*_rst_sync.release_q*}]

# Calorimeter queue crossings
# The two clocks are not put in asynchronous groups, because the timer would then drop
# every delay limit between them. Each crossing gets a limit of its own instead.
set queue u_cal.u_queue

# Uncertainty between the clocks
# The capture window is measured from the edges as they reach the pins, so the jitter of
# either clock moves the window with its edge and is left out. The 10 ps on each side
# cover the skew that the extracted trees do not show, as for hold within clk.
foreach {from to} {cal_clk clk clk cal_clk} {
  set_clock_uncertainty -setup 10 -from [get_clocks $from] -to [get_clocks $to]
  set_clock_uncertainty -hold 10 -from [get_clocks $from] -to [get_clocks $to]
}

# Time the write pointer against the specification's capture window of 350 ps, with both
# clocks' insertion delays. A write edge more than 350 ps ahead of a clk_i edge must be
# captured on that edge, so each bit must reach the first synchronizer flop, setup
# included, within 350 ps of its write edge. A write edge after the clk_i edge must never
# be captured on it, so each bit must arrive after the flop's hold even when both edges
# meet. The window is this wide because the pointer is delayed by hold buffers to make up
# for the difference of the two insertion delays, which grows more from the fast corner
# to the slow one than the clock trees do.
set capture_window 350
set write_pointer [get_cells $queue.wr_gray_q*]
set write_capture [get_cells $queue.u_wr_gray_sync.capture_q*]
set_max_delay $capture_window -from $write_pointer -to $write_capture
set_min_delay 0 -from $write_pointer -to $write_capture

# The read pointer only frees slots, which at 125 MHz never holds up a sample, so it
# needs only to keep the bits of one step apart. Limit each bit to one clk_i period
# without clock latency, which all bits share. Hold has no meaning between unrelated
# edges, so the minimum delay is 0.
set read_pointer [get_cells $queue.rd_gray_q*]
set read_capture [get_cells $queue.u_rd_gray_sync.capture_q*]
set_max_delay $clock_period -ignore_clock_latency -from $read_pointer -to $read_capture
set_min_delay 0 -ignore_clock_latency -from $read_pointer -to $read_capture

# A slot takes its last write on the edge that moves the write pointer past it and is
# read two clk_i edges after the edge that captures the pointer. The capture window puts that edge at or
# after the write edge, so one clk_i period with both insertion delays leaves a period
# to spare. A slot is not written again until its read has crossed back, so the minimum
# delay is 0 without clock latency.
set slots [get_cells $queue.mem_q*]
set_max_delay $clock_period -from $slots -to [get_clocks clk]
set_min_delay 0 -ignore_clock_latency -from $slots -to [get_clocks clk]
