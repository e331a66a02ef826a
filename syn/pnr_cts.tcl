# reset timed from the clock tree on
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
