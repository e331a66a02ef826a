[tasks]
offer: kind enc
offer_cover: cover enc
parity: kind par
copy_cover: cover copy

[options]
kind: mode prove
kind: depth 4
cover: mode cover
offer_cover: depth 20
copy_cover: depth 20
timeout 240

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
offer: read_slang --top dlp_enc_fv -D FV_ENC_INV --blackboxed-module dlp_enc_intake_rd --blackboxed-module dlp_enc_intake_beat --blackboxed-module dlp_enc_intake_app --blackboxed-module dlp_enc_intake_seg --blackboxed-module dlp_enc_intake_col --blackboxed-module dlp_enc_cwbuf --blackboxed-module dlp_enc_rm --blackboxed-module dlp_enc_wr dlp_pkg.sv dlp_bg_pkg.sv dlp_ram_1r1w.sv dlp_ram_1rw.sv dlp_shift.sv dlp_crc.sv dlp_enc_intake_pkg.sv dlp_enc_parity_pkg.sv dlp_enc_intake_crc.sv dlp_enc_intake_app.sv dlp_enc_intake_beat.sv dlp_enc_intake_seg.sv dlp_enc_intake_col.sv dlp_cmd_queue.sv dlp_rdgen.sv dlp_enc_intake_rd.sv dlp_enc_intake.sv dlp_enc_parity.sv dlp_enc_cwbuf.sv dlp_enc_code.sv dlp_enc_rm_pkg.sv dlp_enc_rm_cbuf.sv dlp_enc_rm_setup.sv dlp_enc_rm.sv dlp_enc_copy.sv dlp_fifo.sv dlp_enc_wr.sv dlp_enc_rate.sv dlp_enc.sv dlp_enc_fv.sv
offer_cover: read_slang --top dlp_enc_fv -D FV_ENC_COVER --blackboxed-module dlp_enc_intake_rd --blackboxed-module dlp_enc_intake_beat --blackboxed-module dlp_enc_intake_app --blackboxed-module dlp_enc_intake_seg --blackboxed-module dlp_enc_intake_col --blackboxed-module dlp_enc_cwbuf --blackboxed-module dlp_enc_rm --blackboxed-module dlp_enc_wr dlp_pkg.sv dlp_bg_pkg.sv dlp_ram_1r1w.sv dlp_ram_1rw.sv dlp_shift.sv dlp_crc.sv dlp_enc_intake_pkg.sv dlp_enc_parity_pkg.sv dlp_enc_intake_crc.sv dlp_enc_intake_app.sv dlp_enc_intake_beat.sv dlp_enc_intake_seg.sv dlp_enc_intake_col.sv dlp_cmd_queue.sv dlp_rdgen.sv dlp_enc_intake_rd.sv dlp_enc_intake.sv dlp_enc_parity.sv dlp_enc_cwbuf.sv dlp_enc_code.sv dlp_enc_rm_pkg.sv dlp_enc_rm_cbuf.sv dlp_enc_rm_setup.sv dlp_enc_rm.sv dlp_enc_copy.sv dlp_fifo.sv dlp_enc_wr.sv dlp_enc_rate.sv dlp_enc.sv dlp_enc_fv.sv
parity: read_slang --top dlp_enc_parity_fv -D FV_PAR_INV dlp_pkg.sv dlp_bg_pkg.sv dlp_shift.sv dlp_enc_intake_pkg.sv dlp_enc_parity_pkg.sv dlp_enc_parity.sv dlp_enc_parity_fv.sv
copy_cover: read_slang --top dlp_enc_copy_fv dlp_pkg.sv dlp_enc_rm_pkg.sv dlp_enc_copy.sv dlp_enc_copy_fv.sv
enc: hierarchy -top dlp_enc_fv
enc: cutpoint -blackbox
enc: prep -top dlp_enc_fv
par: prep -top dlp_enc_parity_fv
copy: prep -top dlp_enc_copy_fv
flatten
opt_clean

[files]
dlp_pkg.sv ${DLP_ROOT}/rtl/pkg/dlp_pkg.sv
dlp_bg_pkg.sv ${DLP_ROOT}/rtl/pkg/dlp_bg_pkg.sv
dlp_ram_1r1w.sv ${DLP_ROOT}/rtl/common/dlp_ram_1r1w.sv
dlp_ram_1rw.sv ${DLP_ROOT}/rtl/common/dlp_ram_1rw.sv
dlp_shift.sv ${DLP_ROOT}/rtl/core/dlp_shift.sv
dlp_crc.sv ${DLP_ROOT}/rtl/out/dlp_crc.sv
dlp_enc_intake_pkg.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_pkg.sv
dlp_enc_parity_pkg.sv ${DLP_ROOT}/rtl/enc/dlp_enc_parity_pkg.sv
dlp_enc_intake_crc.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_crc.sv
dlp_enc_intake_app.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_app.sv
dlp_enc_intake_beat.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_beat.sv
dlp_enc_intake_seg.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_seg.sv
dlp_enc_intake_col.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_col.sv
dlp_cmd_queue.sv ${DLP_ROOT}/rtl/common/dlp_cmd_queue.sv
dlp_rdgen.sv ${DLP_ROOT}/rtl/common/dlp_rdgen.sv
dlp_enc_intake_rd.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake_rd.sv
dlp_enc_intake.sv ${DLP_ROOT}/rtl/enc/dlp_enc_intake.sv
dlp_enc_parity.sv ${DLP_ROOT}/rtl/enc/dlp_enc_parity.sv
dlp_enc_cwbuf.sv ${DLP_ROOT}/rtl/enc/dlp_enc_cwbuf.sv
dlp_enc_code.sv ${DLP_ROOT}/rtl/enc/dlp_enc_code.sv
dlp_enc_rm_pkg.sv ${DLP_ROOT}/rtl/enc/dlp_enc_rm_pkg.sv
dlp_enc_rm_cbuf.sv ${DLP_ROOT}/rtl/enc/dlp_enc_rm_cbuf.sv
dlp_enc_rm_setup.sv ${DLP_ROOT}/rtl/enc/dlp_enc_rm_setup.sv
dlp_enc_rm.sv ${DLP_ROOT}/rtl/enc/dlp_enc_rm.sv
dlp_enc_copy.sv ${DLP_ROOT}/rtl/enc/dlp_enc_copy.sv
dlp_fifo.sv ${DLP_ROOT}/rtl/common/dlp_fifo.sv
dlp_enc_wr.sv ${DLP_ROOT}/rtl/enc/dlp_enc_wr.sv
dlp_enc_rate.sv ${DLP_ROOT}/rtl/enc/dlp_enc_rate.sv
dlp_enc.sv ${DLP_ROOT}/rtl/enc/dlp_enc.sv
dlp_enc_fv.sv ${DLP_ROOT}/formal/dlp_enc_fv.sv
dlp_enc_parity_fv.sv ${DLP_ROOT}/formal/dlp_enc_parity_fv.sv
dlp_enc_copy_fv.sv ${DLP_ROOT}/formal/dlp_enc_copy_fv.sv
