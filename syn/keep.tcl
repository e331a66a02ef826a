# cut sub-modules out of a layout part
# The instances of DLP_CUT_UNITS, black boxes in this run, are removed and their pins become
# ports of the part, named after the instance. Their clock and reset pins are dropped, because
# the part's own clk_i and rst_ni drive them.
if {[info exists ::env(DLP_CUT_UNITS)] && [llength $::env(DLP_CUT_UNITS)] > 0} {
  set cut_types [lmap unit $::env(DLP_CUT_UNITS) {string cat t:$unit}]
  foreach path [tee -q -s result.string select -list {*}$cut_types] {
    regexp {^([^/]+)/(.+)$} $path -> module instance
    set name [regsub -all {_+} [regsub -all {[^A-Za-z0-9_]} $instance _] _]
    yosys cd $module
    if {$name ne $instance} {
      yosys rename $instance $name
    }
    yosys cd
    yosys expose -evert -sep _ $module/c:$name
    yosys delete -port $module/w:${name}_clk_i $module/w:${name}_rst_ni
  }
}

# units keep their hierarchy
# the front end names every instance's module after its path (dlp_cnu$dlp_top.u_core.u_cnu), so
# units are matched by prefix
foreach unit $::env(DLP_KEEP_UNITS) {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}

# Give every black-boxed unit a zero gate cost. The keep estimate of the hierarchical flow stops
# on a black box without one, and the unit is synthesized in its own run anyway.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach unit $::env(SYNTH_BLACKBOXES) {
    setattr -mod -set gate_cost_equivalent 0 "=$unit"
  }
}
