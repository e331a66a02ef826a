localparam logic [1:0] PH_IDLE = 2'd0;
localparam logic [1:0] PH_FIN = 2'd3;
localparam logic [1:0] HQ_WAIT = 2'd0;
localparam logic [2:0] IS_HARQ_WAIT = 3'd1;

// the high ring takes a task only in the idle or finalize phase, and holds at most one
always_comb begin
  assert (gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.pend_cnt_q <= 2'd1);
  if (gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.pend_cnt_q != '0) begin
    assert (gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.phase_q == PH_IDLE
            || gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.phase_q == PH_FIN);
  end
end

// The mutated compare and hold differ only from the handshake of a task without combining to
// the next handshake. In that time the high ring's context has no HARQ read to start, and the
// normal ring's issue has left its idle state without waiting for a HARQ read.
always_comb begin
  if (gold.g_prio[dlp_pkg::PRIO_HI].u_order.compare_q != gate.g_prio[dlp_pkg::PRIO_HI].u_order.compare_q
      || gold.g_prio[dlp_pkg::PRIO_HI].u_order.hold_q != gate.g_prio[dlp_pkg::PRIO_HI].u_order.hold_q) begin
    if (gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.pend_cnt_q != '0) begin
      assert (!gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.pend_q[0].harq_combine);
    end else begin
      assert (gold.g_prio[dlp_pkg::PRIO_HI].u_ctx.harq_q != HQ_WAIT);
    end
  end
  if (gold.g_prio[dlp_pkg::PRIO_LO].u_order.compare_q != gate.g_prio[dlp_pkg::PRIO_LO].u_order.compare_q
      || gold.g_prio[dlp_pkg::PRIO_LO].u_order.hold_q != gate.g_prio[dlp_pkg::PRIO_LO].u_order.hold_q) begin
    assert (gold.g_prio[dlp_pkg::PRIO_LO].g_ahead.u_issue.state_q != IS_HARQ_WAIT);
  end
end
