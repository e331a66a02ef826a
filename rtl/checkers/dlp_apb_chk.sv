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
    input logic                  pslverr_o,

    input logic regs_core_pack_en_o
);

  localparam logic [APB_ADDR_W-1:0] PACK_CTRL_ADDR = 12'h034;

  // subordinate quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o && !pslverr_o);

  // manager sequencing
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);
  a_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i
      && $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i}
  ));
  a_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  // response timing
  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> pready_o);

  // PACK_CTRL follows its full-strobe writes and nothing else
  logic pack_write;

  assign pack_write = psel_i && penable_i && !pready_o && pwrite_i && pstrb_i == '1
      && paddr_i == PACK_CTRL_ADDR;

  a_pack_en_reset :
  assert property (@(posedge clk_i) !rst_ni |-> regs_core_pack_en_o == PACK_ENABLE_RESET);
  a_pack_en_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_write |=> regs_core_pack_en_o == $past(
      pwdata_i[0]
  ));
  a_pack_en_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pack_write |=> $stable(
      regs_core_pack_en_o
  ));

endmodule

bind dlp_regs dlp_apb_chk u_apb_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .paddr_i            (paddr_i),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .pready_o           (pready_o),
    .pslverr_o          (pslverr_o),
    .regs_core_pack_en_o(regs_core_pack_en_o)
);
