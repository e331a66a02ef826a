set reports $::env(DLP_STA_REPORTS)
file mkdir $reports

# slow corner
foreach lib $::env(DLP_STA_LIBS) {
  read_liberty $lib
}
read_db $::env(DLP_STA_DB)
read_sdc $::env(DLP_STA_SDC)

# constraint coverage
check_setup -verbose > $reports/check_setup.txt

# Split every net with more than 16 loads into a balanced tree of buffers. Synthesis buffers
# only inside each kept module, and a net into macro pins or across module ports (an enable into
# all 384 check-node lanes) would otherwise be timed as one gate driving thousands of pins. There
# is no placement yet, so wires are ideal. The clock and the two reset nets are left alone.
set max_fanout 16
set block [ord::get_db_block]
set buffer [[ord::get_db] findMaster BUFx4_ASAP7_75t_R]
set untouched {clk_i rst_ni rst_n}
set buffers 0
set trees 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND" || $type eq "CLOCK"} {
    continue
  }
  if {[lsearch -exact $untouched [$net getName]] >= 0} {
    continue
  }
  set driver ""
  set sinks {}
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      set driver $iterm
    } else {
      lappend sinks $iterm
    }
  }
  set ports [llength [$net getBTerms]]
  if {[llength $sinks] + $ports <= $max_fanout} {
    continue
  }
  if {$driver ne "" && [string match "TIE*" [[[$driver getInst] getMaster] getName]]} {
    continue
  }
  incr trees
  while {[llength $sinks] + $ports > $max_fanout} {
    set inputs {}
    for {set first 0} {$first < [llength $sinks]} {incr first $max_fanout} {
      incr buffers
      set inst [odb::dbInst_create $block $buffer "dlp_fanout_buf_$buffers"]
      set branch [odb::dbNet_create $block "dlp_fanout_net_$buffers"]
      [$inst findITerm A] connect $net
      [$inst findITerm Y] connect $branch
      foreach sink [lrange $sinks $first [expr {$first + $max_fanout - 1}]] {
        $sink disconnect
        $sink connect $branch
      }
      lappend inputs [$inst findITerm A]
    }
    set sinks $inputs
  }
}
set report [open $reports/buffering.txt w]
puts $report "$trees nets split into trees of $buffers BUFx4_ASAP7_75t_R, at most $max_fanout loads per net"
close $report

# summary figures
report_wns -digits 1 > $reports/wns.txt
report_tns -digits 1 > $reports/tns.txt

# worst endpoints, one path each
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format json \
  -digits 1 > $reports/paths.json
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format full \
  -fields {fanout} -digits 1 > $reports/paths.txt

# worst endpoints between flops, where the port delays play no part
report_checks -path_delay max -from [all_registers] -to [all_registers] -group_path_count 1000 \
  -endpoint_path_count 1 -format json -digits 1 > $reports/internal.json

# failing endpoints
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 \
  -format end -digits 1 > $reports/failing.txt

# endpoints within a margin of the period, which the ideal wires leave optimistic
if {[info exists ::env(DLP_STA_MARGIN)]} {
  report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
    -slack_max $::env(DLP_STA_MARGIN) -format json -digits 1 > $reports/margin.json
}
