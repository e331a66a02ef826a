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
    .out_core_rd_segment_o(out_core_rd_segment_o),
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
    .out_jobq_cb_done_o(out_jobq_cb_done_o),
    .ring_reserved_i({u_queue.g_ring[1].reserved_q, u_queue.g_ring[0].reserved_q}),
    .ring_beat_count_i({u_queue.g_ring[1].beat_count, u_queue.g_ring[0].beat_count}),
    .ring_cmd_count_i({u_queue.g_ring[1].cmd_count, u_queue.g_ring[0].cmd_count}),
    .active_prio_i(cb_prio_q),
    .active_cb_i(cb_q)
);

bind dlp_shift dlp_shift_chk #(
    .LANES(LANES),
    .WIDTH(WIDTH),
    .SEGMENTS_MAX(SEGMENTS_MAX)
) u_shift_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (in_valid_i),
    .in_z_i       (in_z_i),
    .in_segments_i(in_segments_i),
    .in_amount_i  (in_amount_i),
    .in_inverse_i (in_inverse_i),
    .in_data_i    (in_data_i),
    .out_valid_o  (out_valid_o),
    .out_data_o   (out_data_o)
);

bind dlp_cnu dlp_cnu_chk #(
    .LANES(LANES)
) u_cnu_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .rd_valid_s3_i     (rd_valid_s3_i),
    .rd_first_s3_i     (rd_first_s3_i),
    .rd_last_s3_i      (rd_last_s3_i),
    .rd_pos_s3_i       (rd_pos_s3_i),
    .rd_msg_zero_s3_i  (rd_msg_zero_s3_i),
    .rd_offset_s3_i    (rd_offset_s3_i),
    .rd_rec_s3_i       (rd_rec_s3_i),
    .rd_app_s3_i       (rd_app_s3_i),
    .rd_v2c_s3_o       (rd_v2c_s3_o),
    .acc_rec_valid_s5_o(acc_rec_valid_s5_o),
    .acc_rec_s5_o      (acc_rec_s5_o),
    .wr_valid_s5_i     (wr_valid_s5_i),
    .wr_pos_s5_i       (wr_pos_s5_i),
    .wr_offset_s5_i    (wr_offset_s5_i),
    .wr_rec_s5_i       (wr_rec_s5_i),
    .wr_v2c_s5_i       (wr_v2c_s5_i),
    .wr_valid_s6_o     (wr_valid_s6_o),
    .wr_app_s6_o       (wr_app_s6_o)
);

// encoder jobs, code blocks and ends, and its internal streams
bind dlp_enc dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_enc_job_t))
) u_job_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (jobq_enc_job_valid_i),
    .ready_i  (enc_jobq_job_ready_o),
    .payload_i(jobq_enc_job_i)
);

bind dlp_enc dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_enc_cb_t))
) u_cb_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (code_rate_cb_valid),
    .ready_i  (code_rate_cb_ready),
    .payload_i(code_rate_cb)
);

bind dlp_enc dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_enc_done_t))
) u_done_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (enc_jobq_done_valid_o),
    .ready_i  (jobq_enc_done_ready_i),
    .payload_i(enc_jobq_done_o)
);

bind dlp_enc_parity dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(load_blk_i[0]) + 1 + $bits(load_z_i[0]) + $bits(load_ils_i[0]))
) u_load_hs_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(load_valid_i),
    .ready_i(load_ready_o),
    .payload_i({
      load_blk_i[1],
      load_bg_i[1],
      load_z_i[1],
      load_ils_i[1],
      load_blk_i[0],
      load_bg_i[0],
      load_z_i[0],
      load_ils_i[0]
    })
);

bind dlp_enc_intake_beat dlp_hs_chk #(
    .WIDTH($bits(chunk_data_o) + 1 + $bits(chunk_bytes_o))
) u_chunk_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (chunk_valid_o),
    .ready_i  (chunk_ready_i),
    .payload_i({chunk_data_o, chunk_last_o, chunk_bytes_o})
);

bind dlp_enc_intake_app dlp_hs_chk #(
    .WIDTH($bits(out_data_o))
) u_out_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_valid_o),
    .ready_i  (out_ready_i),
    .payload_i(out_data_o)
);

bind dlp_enc_intake_seg dlp_hs_chk #(
    .WIDTH($bits(out_data_o))
) u_out_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_valid_o),
    .ready_i  (out_ready_i),
    .payload_i(out_data_o)
);
