# Timing constraints, one 400 MHz clock (times in picoseconds)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays: the bridge, firmware bus and back end are registered on their side
set data_inputs [remove_from_collection [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 1000 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# Reset is unbuffered before placement, so only data pins are timed until then
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
