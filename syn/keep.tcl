# units keep their hierarchy
# the front end names every instance's module after its path (dlp_cnu$dlp_top.u_core.u_cnu), so
# units are matched by prefix
foreach unit $::env(DLP_KEEP_UNITS) {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
