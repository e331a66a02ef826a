always_comb begin
  if (gold.u_regs.regs_jobq_abort_valid_o != '0) begin
    assert (gold.u_regs.regs_jobq_abort_tag_o == gate.u_regs.regs_jobq_abort_tag_o);
  end
end
