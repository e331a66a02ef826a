always_comb begin
  if (gold.held_valid_q) begin
    assert (gold.held_final_q == gate.held_final_q);
  end
end
