module dlp_apb_mon
  import dlp_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [11:0] paddr_i,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [31:0] pwdata_i,
    input logic        pready_i,
    input logic        pslverr_i
);

  logic [3:0] rst_count_q;
  logic       in_reset;
  logic       powered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_count_q <= '0;
    end else if (rst_count_q != '1) begin
      rst_count_q <= rst_count_q + 4'd1;
    end
  end

  // the first edge can still show random state, because a reset that is already low at time
  // zero only takes effect at that edge
  assign powered  = tb_cycle > 1;
  assign in_reset = !rst_ni || rst_count_q < 4'(SYNC_CYCLES);

  a_reset_pready :
  assert property (@(posedge clk_i) in_reset && powered |-> !pready_i)
  else $error("PREADY high in reset");

  // at most one wait state once out of reset
  a_one_wait :
  assert property (@(posedge clk_i) disable iff (in_reset)
                   psel_i && penable_i && !pready_i |=> pready_i)
  else $error("APB access took more than one wait state");

  // requester side, checks the testbench itself
  a_setup_first :
  assert property (@(posedge clk_i) $rose(penable_i) |-> $past(psel_i) && !$past(penable_i))
  else $error("APB access phase without a setup phase");

  a_access_stable :
  assert property (@(posedge clk_i) psel_i && penable_i && !pready_i |=> psel_i && penable_i
                   && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("APB request changed in a wait state");

endmodule
