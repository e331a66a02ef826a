rtl/pkg/dlp_pkg.sv
rtl/common/dlp_ram_1r1w.sv
rtl/common/dlp_fifo.sv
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
rtl/checkers/dlp_hs_chk.sv
rtl/checkers/dlp_fifo_chk.sv
rtl/checkers/dlp_cmd_queue_chk.sv
rtl/checkers/dlp_rrec_chk.sv
rtl/checkers/dlp_harq_chk.sv
rtl/checkers/dlp_harq_order_chk.sv
rtl/checkers/dlp_front_stage_chk.sv
