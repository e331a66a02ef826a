[tasks]
frozen: kind

[options]
kind: mode prove
kind: depth 2
timeout 600

[engines]
kind: smtbmc bitwuzla

[script]
read_slang --top dlp_llrmem_app_fv -D FV_LLRMEM_INV --blackboxed-module dlp_ram_1r1w dlp_pkg.sv dlp_ram_1r1w.sv dlp_llrmem_app.sv dlp_llrmem_app_fv.sv
hierarchy -top dlp_llrmem_app_fv
cutpoint -blackbox
prep -top dlp_llrmem_app_fv
flatten
opt_clean

[files]
dlp_pkg.sv ${DLP_ROOT}/rtl/pkg/dlp_pkg.sv
dlp_ram_1r1w.sv ${DLP_ROOT}/rtl/common/dlp_ram_1r1w.sv
dlp_llrmem_app.sv ${DLP_ROOT}/rtl/core/dlp_llrmem_app.sv
dlp_llrmem_app_fv.sv ${DLP_ROOT}/formal/dlp_llrmem_app_fv.sv
