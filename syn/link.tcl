foreach lef $::env(DLP_LINK_LEFS) {
  read_lef $lef
}
foreach lib $::env(DLP_LINK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DLP_LINK_NETLIST)
link_design $::env(DLP_LINK_TOP)

# instances by cell type, compared with the unit netlists by syn/report.py
set counts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict incr counts [[$inst getMaster] getName]
}
set report [open $::env(DLP_LINK_CELLS) w]
dict for {master count} $counts {
  puts $report "$master $count"
}
close $report

write_db $::env(DLP_LINK_DB)
