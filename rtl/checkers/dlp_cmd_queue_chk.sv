module dlp_cmd_queue_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input logic full_o,
    input logic valid_o,
    input logic ready_i
);

  a_load_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !full_o);

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> valid_o);

  a_spare_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> valid_o);

endmodule

bind dlp_cmd_queue dlp_cmd_queue_chk u_cmd_queue_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .load_i (load_i),
    .full_o (full_o),
    .valid_o(valid_o),
    .ready_i(ready_i)
);
