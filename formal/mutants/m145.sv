// LLR bursts granted two or more cycles ago and not yet ended, counted at the ports
logic llr_grant_q = 1'b0;
logic [5:0] llr_bursts_q = '0;

always_ff @(posedge clk_i) begin
  if (!rst_ni) begin
    llr_grant_q  <= 1'b0;
    llr_bursts_q <= '0;
  end else begin
    llr_grant_q  <= grant_i[1];
    llr_bursts_q <= llr_bursts_q + 6'(llr_grant_q)
        - 6'(in_valid_i[1] && gold_in_ready_o[1] && gold.in_beat_i[1].last);
  end
end

// The read port shows the LLR client a beat only within a burst granted to it at least two
// cycles before. dlp_axi_rd fills a client's slots only from its own ARs, and a beat passes the
// AR register, the R capture register and the slot RAM on its way.
always_comb begin
  if (rst_ni && in_valid_i[1]) begin
    assume (llr_bursts_q != '0);
  end
end

always_comb begin
  if (rst_ni) begin
    assert (llr_grant_q == gold.grant_q[1]);
    assert (llr_bursts_q == gold.g_rec[1].rec_cnt_q);
  end
end
