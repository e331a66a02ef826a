set reports $::env(REPORTS_DIR)/layout
file mkdir $reports

# every endpoint at both corners
foreach {check delay} {setup max hold min} {
  foreach corner {WC BC} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -format end -digits 1 -no_line_splits > $reports/${check}_$corner.txt
  }
}
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $reports/setup_WC_paths.txt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $reports/hold_BC_paths.txt

# floorplan and cells
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict incr macros [$master getName]
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
  }
}

set design [open $reports/design.txt w]
puts $design [format "die_area %.1f" [expr {[[$block getDieArea] area] / double($micron * $micron)}]]
puts $design [format "core_area %.1f" [expr {[[$block getCoreArea] area] / double($micron * $micron)}]]
puts $design [format "design_area %.1f" [expr {[rsz::design_area] * 1e12}]]
puts $design [format "utilization %.1f" [expr {[rsz::utilization] * 100}]]
puts $design "cells $cells"
dict for {name count} $macros {
  puts $design "macro $name $count"
}
close $design
