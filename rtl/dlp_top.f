rtl/pkg/dlp_pkg.sv
rtl/pkg/dlp_bg_pkg.sv
rtl/pkg/dlp_sched_pkg.sv
rtl/pkg/dlp_sched_lookup_pkg.sv
rtl/common/dlp_ram_1r1w.sv
rtl/common/dlp_fifo.sv
rtl/common/dlp_rst_sync.sv
rtl/core/dlp_shift.sv
rtl/core/dlp_cnu_lane.sv
rtl/core/dlp_cnu.sv
rtl/core/dlp_llrmem_load.sv
rtl/core/dlp_llrmem_app.sv
rtl/core/dlp_llrmem_fwd.sv
rtl/core/dlp_llrmem_rec.sv
rtl/core/dlp_llrmem_pack.sv
rtl/core/dlp_llrmem.sv
rtl/core/dlp_sched_fetch.sv
rtl/core/dlp_sched_seg.sv
rtl/core/dlp_sched.sv
rtl/core/dlp_term.sv
rtl/core/dlp_core.sv
rtl/front/dlp_rrec_fifo.sv
rtl/front/dlp_rrec_ram_fifo.sv
rtl/common/dlp_cmd_queue.sv
rtl/common/dlp_rdgen.sv
rtl/front/dlp_rrec_fetch.sv
rtl/front/dlp_rrec_issue.sv
rtl/front/dlp_rrec_ctx.sv
rtl/front/dlp_rrec_ctb.sv
rtl/front/dlp_rrec_seg.sv
rtl/front/dlp_rrec_acc.sv
rtl/front/dlp_rrec_fin.sv
rtl/front/dlp_rrec.sv
rtl/front/dlp_harq.sv
rtl/front/dlp_harq_order.sv
rtl/front/dlp_front_stage.sv
rtl/front/dlp_front.sv
rtl/job/dlp_axi_arb.sv
rtl/job/dlp_axi_rd.sv
rtl/job/dlp_axi_wr.sv
rtl/job/dlp_axi_resp.sv
rtl/job/dlp_axi.sv
rtl/job/dlp_regs.sv
rtl/job/dlp_jobq_check.sv
rtl/job/dlp_jobq_setup.sv
rtl/job/dlp_jobq_abort.sv
rtl/job/dlp_jobq_disp.sv
rtl/job/dlp_jobq_ring.sv
rtl/job/dlp_jobq_log.sv
rtl/job/dlp_jobq.sv
rtl/out/dlp_crc.sv
rtl/out/dlp_out_place.sv
rtl/out/dlp_out_crc.sv
rtl/out/dlp_out_queue.sv
rtl/out/dlp_out.sv
rtl/common/dlp_ram_1rw.sv
rtl/enc/dlp_enc_intake_pkg.sv
rtl/enc/dlp_enc_parity_pkg.sv
rtl/enc/dlp_enc_intake_crc.sv
rtl/enc/dlp_enc_intake_app.sv
rtl/enc/dlp_enc_intake_beat.sv
rtl/enc/dlp_enc_intake_seg.sv
rtl/enc/dlp_enc_intake_col.sv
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
rtl/dlp_top.sv
rtl/checkers/dlp_hs_chk.sv
rtl/checkers/dlp_fifo_chk.sv
rtl/checkers/dlp_cmd_queue_chk.sv
rtl/checkers/dlp_apb_chk.sv
rtl/checkers/dlp_axi_chk.sv
rtl/checkers/dlp_cnu_chk.sv
rtl/checkers/dlp_core_chk.sv
rtl/checkers/dlp_enc_chk.sv
rtl/checkers/dlp_enc_code_chk.sv
rtl/checkers/dlp_enc_job_chk.sv
rtl/checkers/dlp_enc_parity_chk.sv
rtl/checkers/dlp_harq_chk.sv
rtl/checkers/dlp_harq_order_chk.sv
rtl/checkers/dlp_front_stage_chk.sv
rtl/checkers/dlp_jobq_chk.sv
rtl/checkers/dlp_jobq_cmd_chk.sv
rtl/checkers/dlp_llrmem_chk.sv
rtl/checkers/dlp_llrmem_app_chk.sv
rtl/checkers/dlp_llrmem_rec_chk.sv
rtl/checkers/dlp_out_chk.sv
rtl/checkers/dlp_rrec_chk.sv
rtl/checkers/dlp_sched_chk.sv
rtl/checkers/dlp_shift_chk.sv
rtl/checkers/dlp_top_chk.sv
rtl/checkers/dlp_rec_order_chk.sv
