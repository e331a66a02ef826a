[tasks]
resume: kind resume
start: rank start
start_product: bmc product flat
start_cover: cover product flat

[options]
kind: mode prove
kind: depth 6
rank: mode prove
rank: depth 6
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 60
timeout 900

[engines]
kind: smtbmc yices
rank: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
resume: read_slang --top dlp_sched_fv -D FV_SCHED_RESUME -D FV_SCHED_INV -D FV_SCHED_REDUCED dlp_bg_pkg.sv dlp_pkg.sv dlp_sched_pkg.sv dlp_sched_lookup_pkg.sv dlp_sched_fetch.sv dlp_sched_seg.sv dlp_sched.sv dlp_sched_fv.sv
start: read_slang --top dlp_sched_fv -D FV_SCHED_START -D FV_SCHED_INV -D FV_SCHED_REDUCED dlp_bg_pkg.sv dlp_pkg.sv dlp_sched_pkg.sv dlp_sched_lookup_pkg.sv dlp_sched_fetch.sv dlp_sched_seg.sv dlp_sched.sv dlp_sched_fv.sv
product: read_slang --top dlp_sched_fv -D FV_SCHED_START dlp_bg_pkg.sv dlp_pkg.sv dlp_sched_pkg.sv dlp_sched_lookup_pkg.sv dlp_sched_fetch.sv dlp_sched_seg.sv dlp_sched.sv dlp_sched_fv.sv
prep -top dlp_sched_fv
flat: flatten
flat: memory_map
flat: opt -full
flat: techmap
flat: opt -full
flat: async2sync
flat: opt -full
flat: opt_dff -sat
flat: opt_clean

[files]
dlp_bg_pkg.sv ${DLP_ROOT}/formal/pkg/dlp_bg_pkg.sv
dlp_pkg.sv ${DLP_FV_BUILD}/dlp_pkg.sv
dlp_sched_pkg.sv ${DLP_ROOT}/formal/pkg/dlp_sched_pkg.sv
dlp_sched_lookup_pkg.sv ${DLP_ROOT}/rtl/pkg/dlp_sched_lookup_pkg.sv
dlp_sched_fetch.sv ${DLP_ROOT}/rtl/core/dlp_sched_fetch.sv
dlp_sched_seg.sv ${DLP_ROOT}/rtl/core/dlp_sched_seg.sv
dlp_sched.sv ${DLP_ROOT}/rtl/core/dlp_sched.sv
dlp_sched_fv.sv ${DLP_ROOT}/formal/dlp_sched_fv.sv
