module dlp_apb_chk
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,
    input logic [           2:0] pprot_i,
    input logic                  pready_o,
    input logic                  pslverr_o
);

  // subordinate quiet in reset
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o);

  // manager sequencing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i
      && $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  // response timing, at most one wait state
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> pready_o);

endmodule

bind dlp_regs dlp_apb_chk u_apb_chk (.*);
