logic [dlp_pkg::ENC_BUF_W + dlp_pkg::COL_W - 1:0] dlp_mutant_copy_rd;

assign dlp_mutant_copy_rd = u_dut.copy_rd_q ? {u_dut.copy_rd_buffer_q, u_dut.copy_rd_col_q} : '0;
