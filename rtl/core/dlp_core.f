rtl/pkg/dlp_pkg.sv
rtl/pkg/dlp_bg_pkg.sv
rtl/pkg/dlp_sched_pkg.sv
rtl/pkg/dlp_sched_lookup_pkg.sv
rtl/common/dlp_ram_1r1w.sv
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
rtl/checkers/dlp_hs_chk.sv
rtl/checkers/dlp_shift_chk.sv
rtl/checkers/dlp_cnu_chk.sv
rtl/checkers/dlp_llrmem_chk.sv
rtl/checkers/dlp_llrmem_app_chk.sv
rtl/checkers/dlp_llrmem_rec_chk.sv
rtl/checkers/dlp_sched_chk.sv
rtl/checkers/dlp_core_chk.sv
