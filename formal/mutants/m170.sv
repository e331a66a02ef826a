// a ring's command address differs only before the ring's first fetch grant
for (genvar ring = 0; ring < 2; ring++) begin : g_addr
  always_comb begin
    assert (gold.u_jobq.fetch_cmd_addr_q[ring] == gate.u_jobq.fetch_cmd_addr_q[ring]
        || (!gold.u_jobq.fetch_cmd_valid_q[ring] && gold.u_jobq.fetch_cmd_addr_q[ring] == '0
        && gate.u_jobq.fetch_cmd_addr_q[ring] == '1));
  end
end
