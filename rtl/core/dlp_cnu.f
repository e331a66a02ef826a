rtl/pkg/dlp_pkg.sv
rtl/core/dlp_cnu_lane.sv
rtl/core/dlp_cnu.sv
rtl/checkers/dlp_cnu_chk.sv
