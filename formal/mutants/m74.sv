// the write record holds its reset value for two cycles
logic [1:0] age_q = '0;

always_ff @(posedge clk_i) begin
  if (age_q != 2'd3) begin
    age_q <= age_q + 2'd1;
  end
end

// Segments stay inside the soft buffer of 396 rows of 64 LLRs, as the ncb of every checked
// descriptor does, and no HARQ base row arrives in the two cycles after reset, because it
// answers a read of a code block. The reset value of gate.s2_q takes the write ports then.
always_comb begin
  if (seg_valid_i) begin
    assume (32'(seg_pos_i) + 32'(seg_len_i) <= 32'd25344);
  end
  if (age_q < 2'd2) begin
    assume (base_valid_i == '0);
  end
end

always_comb begin
  assert (gold.s1_addr_q[0] <= 8'd198 && gold.s1_addr_q[1] <= 8'd198);
  if (age_q == 2'd1) begin
    assert (gold.s2_q == '0 && gate.s2_q == '1);
    assert (gold.s3_q == '0 && gate.s3_q == '0);
  end
  if (age_q == 2'd2) begin
    assert (gold.s3_q == '0 && gate.s3_q == '1);
  end
  if (age_q >= 2'd2) begin
    assert (gold.s2_q.valid == gate.s2_q.valid);
    assert (gold.s2_q.we == gate.s2_q.we);
    if (gold.s2_q.valid || gold.s2_q.we != '0) begin
      assert (gold.s2_q == gate.s2_q);
    end
  end
  if (age_q == 2'd3) begin
    assert (gold.s3_q.valid == gate.s3_q.valid);
    assert (gold.s3_q.we == gate.s3_q.we);
    if (gold.s3_q.valid || gold.s3_q.we != '0) begin
      assert (gold.s3_q == gate.s3_q);
    end
  end
end
