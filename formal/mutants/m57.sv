always_comb begin
  if (gold.copy_rd_q) begin
    assert (gold.copy_rd_buffer_q == gate.copy_rd_buffer_q);
    assert (gold.copy_rd_col_q == gate.copy_rd_col_q);
  end
end
