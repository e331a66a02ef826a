module dlp_axi_mon
  import dlp_tb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  3:0] awid_i,
    input logic [ 31:0] awaddr_i,
    input logic [  7:0] awlen_i,
    input logic [  2:0] awsize_i,
    input logic [  1:0] awburst_i,
    input logic         awvalid_i,
    input logic         awready_i,
    input logic [511:0] wdata_i,
    input logic [ 63:0] wstrb_i,
    input logic         wlast_i,
    input logic         wvalid_i,
    input logic         wready_i,
    input logic         bvalid_i,
    input logic         bready_i,
    input logic [  3:0] arid_i,
    input logic [ 31:0] araddr_i,
    input logic [  7:0] arlen_i,
    input logic [  2:0] arsize_i,
    input logic [  1:0] arburst_i,
    input logic         arvalid_i,
    input logic         arready_i,
    input logic         rvalid_i,
    input logic         rready_i,
    input logic         irq_hi_i,
    input logic         irq_lo_i,
    input logic         irq_err_i
);

  logic [3:0] rst_count_q;
  logic       in_reset;
  logic       powered;
  logic       settled;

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
  assign settled  = rst_ni && rst_count_q > 4'(SYNC_CYCLES);

  // quiet while in reset and during the synchronizer cycles
  a_reset_quiet :
  assert property (@(posedge clk_i) in_reset && powered |-> !arvalid_i && !awvalid_i && !wvalid_i
                   && !rready_i && !bready_i)
  else $error("AXI manager active in reset");

  a_reset_irq :
  assert property (@(posedge clk_i) in_reset && powered |-> !irq_hi_i && !irq_lo_i && !irq_err_i)
  else $error("interrupt asserted in reset");

  a_ready_high :
  assert property (@(posedge clk_i) settled |-> rready_i && bready_i)
  else $error("RREADY or BREADY low outside reset");

  // valid held with stable payload until accepted
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_i && !arready_i |=> arvalid_i && $stable(
      araddr_i
  ) && $stable(
      arlen_i
  ) && $stable(
      arid_i
  ) && $stable(
      arsize_i
  ) && $stable(
      arburst_i
  ))
  else $error("AR changed before it was accepted");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_i && !awready_i |=> awvalid_i && $stable(
      awaddr_i
  ) && $stable(
      awlen_i
  ) && $stable(
      awid_i
  ) && $stable(
      awsize_i
  ) && $stable(
      awburst_i
  ))
  else $error("AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wvalid_i && !wready_i |=> wvalid_i && $stable(
      wdata_i
  ) && $stable(
      wstrb_i
  ) && $stable(
      wlast_i
  ))
  else $error("W changed before it was accepted");

  // no bubble inside a write burst
  a_w_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wvalid_i && wready_i && !wlast_i |=> wvalid_i)
  else $error("WVALID dropped inside a burst");

  // command fields
  a_ar_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_i |-> arsize_i == 3'd6 && arburst_i == 2'b01 && arlen_i <= 8'd7
                   && araddr_i[5:0] == 6'd0 && {1'b0, araddr_i[8:6]} + arlen_i[3:0] <= 4'd7)
  else $error("illegal AR fields");

  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_i |-> awsize_i == 3'd6 && awburst_i == 2'b01 && awlen_i <= 8'd7
                   && awaddr_i[5:0] == 6'd0 && {1'b0, awaddr_i[8:6]} + awlen_i[3:0] <= 4'd7)
  else $error("illegal AW fields");

endmodule
