rtl/pkg/dlp_pkg.sv
rtl/pkg/dlp_bg_pkg.sv
rtl/common/dlp_ram_1r1w.sv
rtl/common/dlp_fifo.sv
rtl/common/dlp_ram_1rw.sv
rtl/core/dlp_shift.sv
rtl/out/dlp_crc.sv
rtl/enc/dlp_enc_intake_pkg.sv
rtl/enc/dlp_enc_parity_pkg.sv
rtl/enc/dlp_enc_intake_crc.sv
rtl/enc/dlp_enc_intake_app.sv
rtl/enc/dlp_enc_intake_beat.sv
rtl/enc/dlp_enc_intake_seg.sv
rtl/enc/dlp_enc_intake_col.sv
rtl/common/dlp_cmd_queue.sv
rtl/common/dlp_rdgen.sv
rtl/enc/dlp_enc_intake_rd.sv
rtl/enc/dlp_enc_intake.sv
rtl/enc/dlp_enc_parity.sv
rtl/enc/dlp_enc_cwbuf.sv
rtl/enc/dlp_enc_code.sv
rtl/enc/dlp_enc_rm_pkg.sv
rtl/enc/dlp_enc_rm_cbuf.sv
rtl/enc/dlp_enc_rm_setup.sv
rtl/enc/dlp_enc_rm.sv
rtl/enc/dlp_enc_copy.sv
rtl/enc/dlp_enc_wr.sv
rtl/enc/dlp_enc_rate.sv
rtl/enc/dlp_enc.sv
rtl/checkers/dlp_hs_chk.sv
rtl/checkers/dlp_fifo_chk.sv
rtl/checkers/dlp_cmd_queue_chk.sv
rtl/checkers/dlp_enc_code_chk.sv
rtl/checkers/dlp_enc_parity_chk.sv
rtl/checkers/dlp_enc_chk.sv
rtl/checkers/dlp_enc_job_chk.sv
