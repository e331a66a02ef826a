dv/tb/dlp_tb_pkg.sv
dv/tb/dlp_apb_bfm.sv
dv/tb/dlp_axi_mem_bfm.sv
dv/tb/dlp_apb_mon.sv
dv/tb/dlp_axi_mon.sv
dv/tb/dlp_tb_scoreboard.sv
dv/tb/dlp_tb_watchdog.sv
dv/tb/dlp_tb_irq_mon.sv
dv/tb/dlp_tb_engine_mon.sv
dv/tb/dlp_tb_ar_mon.sv
dv/tb/dlp_tb_loopback.sv
dv/tb/dlp_tb_write_once.sv
dv/tb/dlp_tb_cover.sv
dv/tb/dlp_tb_pack_mon.sv
dv/tb/dlp_tb_port_trace.sv
dv/tb/tb_top.sv
