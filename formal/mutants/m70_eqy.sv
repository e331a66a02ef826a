logic [dlp_pkg::TAG_W-1:0] dlp_mutant_abort_tag;

assign dlp_mutant_abort_tag = (u_dut.u_regs.regs_jobq_abort_valid_o != '0)
    ? u_dut.u_regs.regs_jobq_abort_tag_o : '0;
