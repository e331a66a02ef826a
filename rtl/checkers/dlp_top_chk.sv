bind dlp_out dlp_out_chk #(
    .LANES(LANES)
) u_out_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .core_out_done_valid_i(core_out_done_valid_i),
    .core_out_done_ready_o(core_out_done_ready_o),
    .core_out_done_i(core_out_done_i),
    .out_core_rd_valid_o(out_core_rd_valid_o),
    .out_core_rd_bank_o(out_core_rd_bank_o),
    .out_core_rd_col_o(out_core_rd_col_o),
    .core_out_rd_valid_i(core_out_rd_valid_i),
    .core_out_rd_data_i(core_out_rd_data_i),
    .out_core_release_valid_o(out_core_release_valid_o),
    .out_core_release_bank_o(out_core_release_bank_o),
    .out_axi_wr_cmd_valid_o(out_axi_wr_cmd_valid_o),
    .out_axi_wr_cmd_ready_i(out_axi_wr_cmd_ready_i),
    .out_axi_wr_cmd_o(out_axi_wr_cmd_o),
    .out_axi_wr_beat_valid_o(out_axi_wr_beat_valid_o),
    .out_axi_wr_beat_ready_i(out_axi_wr_beat_ready_i),
    .out_axi_wr_beat_o(out_axi_wr_beat_o),
    .axi_out_wr_resp_valid_i(axi_out_wr_resp_valid_i),
    .axi_out_wr_resp_err_i(axi_out_wr_resp_err_i),
    .out_jobq_cb_done_valid_o(out_jobq_cb_done_valid_o),
    .out_jobq_cb_done_ready_i(out_jobq_cb_done_ready_i),
    .out_jobq_cb_done_o(out_jobq_cb_done_o),
    .ring_reserved_i({g_ring[1].reserved_q, g_ring[0].reserved_q}),
    .ring_beat_count_i({g_ring[1].beat_count, g_ring[0].beat_count}),
    .ring_cmd_count_i({g_ring[1].cmd_count, g_ring[0].cmd_count}),
    .active_prio_i(cb_prio_q),
    .active_cb_i(cb_q)
);

bind dlp_shift dlp_shift_chk #(
    .LANES(LANES),
    .WIDTH(WIDTH)
) u_shift_chk (.*);

bind dlp_cnu dlp_cnu_chk #(.LANES(LANES)) u_cnu_chk (.*);
