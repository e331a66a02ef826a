module dlp_top_reset_tb;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic         clk;
  logic         rst_n;
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
  logic         irq_hi;
  logic         irq_lo;
  logic         irq_err;
  int unsigned  cycle;
  int unsigned  failures;
  int unsigned  data_unknown;

  dlp_top u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .irq_hi_o       (irq_hi),
      .irq_lo_o       (irq_lo),
      .irq_err_o      (irq_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check_known(input string name, input logic unknown);
    if (unknown) begin
      $display("dlp_top reset: %s unknown at cycle %0d after reset", name, cycle);
      failures++;
    end
  endtask

  // payloads of the ports may stay unknown while their valid is low, so they are only counted
  task automatic count_unknown(input string name, input logic unknown);
    if (unknown && cycle == IDLE_CYCLES) begin
      $display("dlp_top reset: payload %s unknown at cycle %0d, not a control output", name, cycle);
      data_unknown++;
    end
  endtask

  // the flops start unknown, the bus is idle and every subordinate is ready from the first cycle on
  initial begin
    rst_n   = 1'b0;
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    awready = 1'b1;
    wready  = 1'b1;
    bid     = '0;
    bresp   = '0;
    bvalid  = 1'b0;
    arready = 1'b1;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
    rvalid  = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n        = 1'b1;
    failures     = 0;
    data_unknown = 0;
    for (cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("pready_o", $isunknown(pready));
      check_known("pslverr_o", $isunknown(pslverr));
      check_known("m_axi_awvalid_o", $isunknown(awvalid));
      check_known("m_axi_wvalid_o", $isunknown(wvalid));
      check_known("m_axi_bready_o", $isunknown(bready));
      check_known("m_axi_arvalid_o", $isunknown(arvalid));
      check_known("m_axi_rready_o", $isunknown(rready));
      check_known("irq_hi_o", $isunknown(irq_hi));
      check_known("irq_lo_o", $isunknown(irq_lo));
      check_known("irq_err_o", $isunknown(irq_err));
      count_unknown("prdata_o", $isunknown(prdata));
      count_unknown("m_axi_awid_o", $isunknown(awid));
      count_unknown("m_axi_awaddr_o", $isunknown(awaddr));
      count_unknown("m_axi_awlen_o", $isunknown(awlen));
      count_unknown("m_axi_awsize_o", $isunknown(awsize));
      count_unknown("m_axi_awburst_o", $isunknown(awburst));
      count_unknown("m_axi_wdata_o", $isunknown(wdata));
      count_unknown("m_axi_wstrb_o", $isunknown(wstrb));
      count_unknown("m_axi_wlast_o", $isunknown(wlast));
      count_unknown("m_axi_arid_o", $isunknown(arid));
      count_unknown("m_axi_araddr_o", $isunknown(araddr));
      count_unknown("m_axi_arlen_o", $isunknown(arlen));
      count_unknown("m_axi_arsize_o", $isunknown(arsize));
      count_unknown("m_axi_arburst_o", $isunknown(arburst));
    end
    if (failures != 0) begin
      $fatal(1, "dlp_top reset: %0d unknown control outputs", failures);
    end
    $display("dlp_top reset: every control output known on each of %0d cycles after reset",
             IDLE_CYCLES);
    $display("dlp_top reset: %0d payload outputs unknown at cycle %0d", data_unknown, IDLE_CYCLES);
    $finish;
  end

endmodule
