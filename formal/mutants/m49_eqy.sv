logic dlp_mutant_held_final;

assign dlp_mutant_held_final = u_dut.held_valid_q && u_dut.held_final_q;
