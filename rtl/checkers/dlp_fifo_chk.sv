module dlp_fifo_chk #(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [COUNT_W-1:0] stored_q
);

  // the writer has no ready, so its parent must leave room by the count
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_q <= COUNT_W'(DEPTH));

endmodule

bind dlp_fifo dlp_fifo_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .stored_q(stored_q)
);

bind dlp_fifo dlp_hs_chk #(
    .WIDTH(WIDTH)
) u_out_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_valid_o),
    .ready_i  (out_ready_i),
    .payload_i(out_data_o)
);
