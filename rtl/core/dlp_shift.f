rtl/pkg/dlp_pkg.sv
rtl/core/dlp_shift.sv
rtl/checkers/dlp_shift_chk.sv
