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
