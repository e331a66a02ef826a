# the flow passes this period to ABC from the first line of this form, so it stays a literal
set clk_period 3125

# share of the period taken outside the unit on a port, at most by the neighbouring unit's
# logic and at least by its fastest clock-to-output
set external_share 0.3
set external_max [expr {$clk_period * $external_share}]
set external_min 20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# clock arrival of the neighbouring unit
# Port delays are taken from the clock pin of one flop of the unit, because the neighbouring
# unit's flops hang on the same clock tree in the assembled instance and see about the same
# insertion delay. Against the ideal edge, a propagated clock would launch every input and
# capture every output early by the whole insertion delay, which shows up as false hold
# violations at the macro write data and hides real ones at the outputs.
set flop_clock_pins [dict create]
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    dict set flop_clock_pins [get_full_name $pin] $pin
  }
}
set reference {}
if {[dict size $flop_clock_pins] > 0} {
  set first_flop [lindex [lsort [dict keys $flop_clock_pins]] 0]
  set reference [list -reference_pin [dict get $flop_clock_pins $first_flop]]
}

# ports, the reset included
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]
set_input_delay -max $external_max -clock clk {*}$reference $input_ports
set_input_delay -min $external_min -clock clk {*}$reference $input_ports
set_output_delay -max $external_max -clock clk {*}$reference $output_ports
set_output_delay -min [expr {-$external_min}] -clock clk {*}$reference $output_ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4.0 $output_ports

# reset
# The reset is cut until the clock tree is built, because its recovery and removal checks mean
# little against an ideal clock. syn/pnr_cts.tcl removes the cut before CTS.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
