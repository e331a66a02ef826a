// a slot whose last write has left stage 2 keeps reads_done set in the mutant until its
// valid clears at stage 5, and the write pointer cannot come back to it before then
function automatic logic in_flight(input logic valid, input logic last, input logic [2:0] slot,
                                   input int unsigned index);
  return valid && last && slot == 3'(index);
endfunction

always_comb begin
  for (int unsigned slot = 0; slot < 8; slot++) begin
    assert (gold.slot_q[slot].valid == gate.slot_q[slot].valid);
    assert (gold.slot_q[slot].ctx == gate.slot_q[slot].ctx);
    assert (gold.slot_q[slot].bank == gate.slot_q[slot].bank);
    assert (gold.slot_q[slot].bg == gate.slot_q[slot].bg);
    assert (gold.slot_q[slot].layer == gate.slot_q[slot].layer);
    assert (gold.slot_q[slot].offset == gate.slot_q[slot].offset);
    assert (gold.slot_q[slot].iter == gate.slot_q[slot].iter);
    assert (gold.slot_q[slot].iter_last == gate.slot_q[slot].iter_last);
    assert (gold.slot_q[slot].deg == gate.slot_q[slot].deg);
    if (in_flight(gold.wr_valid_s3, gold.wr_tag_s3.last, gold.wr_tag_s3.slot, slot)) begin
      assert (gold.wr_ptr_q == 3'(slot + 1));
    end
    if (in_flight(gold.wr_valid_s4, gold.wr_tag_s4.last, gold.wr_tag_s4.slot, slot)) begin
      assert (gold.wr_ptr_q == 3'(slot + 1) || gold.wr_ptr_q == 3'(slot + 2));
    end
    if (in_flight(gold.wr_valid_s5, gold.wr_tag_s5.last, gold.wr_tag_s5.slot, slot)) begin
      assert (gold.wr_ptr_q == 3'(slot + 1) || gold.wr_ptr_q == 3'(slot + 2)
              || gold.wr_ptr_q == 3'(slot + 3));
    end
    if (gold.slot_q[slot].reads_done != gate.slot_q[slot].reads_done) begin
      assert (gate.slot_q[slot].reads_done);
      assert (!gold.slot_q[slot].valid
              || in_flight(gold.wr_valid_s3, gold.wr_tag_s3.last, gold.wr_tag_s3.slot, slot)
              || in_flight(gold.wr_valid_s4, gold.wr_tag_s4.last, gold.wr_tag_s4.slot, slot)
              || in_flight(gold.wr_valid_s5, gold.wr_tag_s5.last, gold.wr_tag_s5.slot, slot));
    end
  end
end
