// a ring's fetch counts beats only after the first run start of its context
logic [1:0] ran_q = '0;

always_ff @(posedge clk_i) begin
  for (int prio = 0; prio < 2; prio++) begin
    if (gold.ctx_fetch_run_start[prio]) begin
      ran_q[prio] <= 1'b1;
    end
  end
end

always_comb begin
  if (ran_q[0]) begin
    assert (gold.g_prio[0].u_fetch.block_beat_q == gate.g_prio[0].u_fetch.block_beat_q);
  end else begin
    assert (!gold.g_prio[0].u_ctx.run_q);
  end
  if (ran_q[1]) begin
    assert (gold.g_prio[1].u_fetch.block_beat_q == gate.g_prio[1].u_fetch.block_beat_q);
  end else begin
    assert (!gold.g_prio[1].u_ctx.run_q);
  end
end
