[tasks]
order: kind order
once: kind once
abort: kind abort
dispatch: kind dispatch
progress: rank flat
progress_cover: cover flat
abort_resolved: deep exact
abort_window: wide window
order_deep: kind
once_deep: kind
dispatch_deep: kind

[options]
kind: mode prove
kind: depth 6
wide: mode prove
wide: depth 6
deep: mode prove
deep: depth 12
rank: mode prove
rank: depth 4
cover: mode cover
cover: depth 44
# the proofs of the deeper table take up to 110 s on an idle core and ran past 240 s with
# the other CI stages on the same cores
timeout 900

[engines]
kind: smtbmc yices
deep: smtbmc yices
rank: smtbmc yices
cover: smtbmc yices
wide: smtbmc bitwuzla

[script]
order: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_ORDER -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
once: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_ONCE -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
abort: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_ABORT -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
dispatch: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_DISPATCH -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
progress: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_PROGRESS -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
progress_cover: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_PROGRESS dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
exact: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_ABORT -D FV_JOBQ_INV -D FV_ABORT_EXACT dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
window: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_WINDOW -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
order_deep: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_DEEP -D FV_JOBQ_ORDER -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
once_deep: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_DEEP -D FV_JOBQ_ONCE -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
dispatch_deep: read_slang --top dlp_jobq_ring_fv -D FV_JOBQ_DEEP -D FV_JOBQ_DISPATCH -D FV_JOBQ_INV dlp_pkg.sv dlp_ram_1r1w.sv dlp_jobq_check.sv dlp_jobq_setup.sv dlp_jobq_abort.sv dlp_jobq_disp.sv dlp_jobq_ring.sv dlp_jobq_ring_fv.sv
setundef -undriven -anyseq
prep -top dlp_jobq_ring_fv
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
dlp_pkg.sv ${DLP_ROOT}/rtl/pkg/dlp_pkg.sv
dlp_ram_1r1w.sv ${DLP_ROOT}/formal/stub/dlp_ram_1r1w.sv
dlp_jobq_check.sv ${DLP_ROOT}/formal/stub/dlp_jobq_check.sv
dlp_jobq_setup.sv ${DLP_ROOT}/formal/stub/dlp_jobq_setup.sv
dlp_jobq_abort.sv ${DLP_ROOT}/rtl/job/dlp_jobq_abort.sv
dlp_jobq_disp.sv ${DLP_ROOT}/rtl/job/dlp_jobq_disp.sv
dlp_jobq_ring.sv ${DLP_ROOT}/rtl/job/dlp_jobq_ring.sv
dlp_jobq_ring_fv.sv ${DLP_ROOT}/formal/dlp_jobq_ring_fv.sv
