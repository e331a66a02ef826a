rtl/pkg/dlp_pkg.sv
rtl/pkg/dlp_bg_pkg.sv
rtl/pkg/dlp_sched_pkg.sv
rtl/pkg/dlp_sched_lookup_pkg.sv
rtl/common/dlp_ram_1r1w.sv
rtl/common/dlp_fifo.sv
rtl/core/dlp_shift.sv
rtl/out/dlp_crc.sv
rtl/out/dlp_out_place.sv
rtl/out/dlp_out_crc.sv
rtl/out/dlp_out_queue.sv
rtl/out/dlp_out.sv
rtl/checkers/dlp_hs_chk.sv
rtl/checkers/dlp_fifo_chk.sv
rtl/checkers/dlp_out_chk.sv
