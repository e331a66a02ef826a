rtl/pkg/dlp_pkg.sv
rtl/common/dlp_ram_1r1w.sv
rtl/job/dlp_axi_arb.sv
rtl/job/dlp_axi_rd.sv
rtl/job/dlp_axi_wr.sv
rtl/job/dlp_axi_resp.sv
rtl/job/dlp_axi.sv
rtl/checkers/dlp_axi_chk.sv
