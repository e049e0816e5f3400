# Samburu-NVMe timing constraints

# Times are in picoseconds, the unit of the ASAP7 standard-cell libraries
set clk_period 2500
set io_max_delay 1000
set io_min_delay 50

# Keep a setup margin for the wires and clock tree that synthesis does not see.
# Synthesis closes each path only to zero slack, so the margin is asked for here.
# The layout sets SMB_SYNTH_MARGIN to 0 and signs off with the clock's own 50 ps.
set clock_uncertainty 50
if {[info exists ::env(SMB_SYNTH_MARGIN)]} {
  set synth_margin $::env(SMB_SYNTH_MARGIN)
} else {
  set synth_margin 250
}

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Time the ports against a virtual copy of the clock. The registers beyond a port
# sit on a clock tree like this one, so the layout gives the copy the tree's
# arrival as its latency, and the port delays count from there.
create_clock -name clk_port -period $clk_period
set all_clocks [get_clocks {clk clk_port}]
set_clock_uncertainty -hold $clock_uncertainty $all_clocks
set_clock_uncertainty -setup [expr {$clock_uncertainty + $synth_margin}] $all_clocks

# Input and output delays
set timed_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $io_max_delay $timed_inputs
set_input_delay -clock clk_port -min $io_min_delay $timed_inputs
set_output_delay -clock clk_port -max $io_max_delay [all_outputs]
set_output_delay -clock clk_port -min $io_min_delay [all_outputs]

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load 2.0 [all_outputs]

# Leave the reset untimed until placement has buffered its fan-out, because before
# that its slack reflects only the missing buffer tree. syn/time_reset.tcl removes
# this exception ahead of clock tree synthesis.
set_false_path -from [get_ports rst_n]
