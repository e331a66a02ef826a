# the flow passes the period to ABC from the first line of this form, so it stays a literal
set clk_period 3125

# share of the period taken outside the unit on every port, by the clock-to-output or setup of
# the neighbouring unit's flops and the few gates beside them
set external_share 0.3
set external_delay [expr {$clk_period * $external_share}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# ports
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]
set_input_delay $external_delay -clock clk $input_ports
set_output_delay $external_delay -clock clk $output_ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4.0 $output_ports

# reset
# the reset net is not buffered before placement, so only data pins are timed until then
set_false_path -from [get_ports rst_ni]
