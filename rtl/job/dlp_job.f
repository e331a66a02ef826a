rtl/pkg/dlp_pkg.sv
rtl/pkg/dlp_bg_pkg.sv
rtl/pkg/dlp_sched_pkg.sv
rtl/pkg/dlp_sched_lookup_pkg.sv
rtl/common/dlp_ram_1r1w.sv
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
rtl/checkers/dlp_hs_chk.sv
rtl/checkers/dlp_axi_chk.sv
rtl/checkers/dlp_apb_chk.sv
rtl/checkers/dlp_jobq_chk.sv
rtl/checkers/dlp_jobq_fetch_chk.sv
