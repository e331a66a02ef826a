localparam logic [1:0] PH_IDLE = 2'd0;
localparam logic [1:0] PH_FIN = 2'd3;
localparam logic [1:0] HQ_WAIT = 2'd0;

// a pending task waits in the idle or finalize phase of the one before it
always_comb begin
  if (gold.u_ctx.pend_valid_q) begin
    assert (gold.u_ctx.phase_q == PH_IDLE || gold.u_ctx.phase_q == PH_FIN);
  end
end

// The mutated compare and hold differ only from the handshake of a task without combining to
// the next handshake, while the context has no HARQ read of its own to wait for.
always_comb begin
  if (gold.u_order.compare_q != gate.u_order.compare_q
      || gold.u_order.hold_q != gate.u_order.hold_q) begin
    if (gold.u_ctx.pend_valid_q) begin
      assert (!gold.u_ctx.pend_q.harq_combine);
    end else begin
      assert (gold.u_ctx.harq_q != HQ_WAIT);
    end
  end
end
