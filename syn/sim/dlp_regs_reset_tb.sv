module dlp_regs_reset_tb
  import dlp_pkg::*;
;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic                                            clk;
  logic                                            rst_n;
  logic           [APB_ADDR_W-1:0]                 paddr;
  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic           [APB_DATA_W-1:0]                 pwdata;
  logic           [           3:0]                 pstrb;
  logic           [           2:0]                 pprot;
  logic                                            pready;
  logic           [APB_DATA_W-1:0]                 prdata;
  logic                                            pslverr;
  logic                                            irq_hi;
  logic                                            irq_lo;
  logic                                            irq_err;
  logic           [           1:0][AXI_ADDR_W-1:0] ring_base;
  logic           [           1:0][RING_IDX_W-1:0] ring_size;
  logic           [           1:0]                 ring_clear;
  logic           [           1:0]                 db_valid;
  logic           [RING_IDX_W-1:0]                 db_count;
  logic           [           1:0]                 abort_valid;
  logic           [     TAG_W-1:0]                 abort_tag;
  logic           [           1:0][  OFFSET_W-1:0] oms_offset;
  logic           [ LATENCY_W-1:0]                 mem_latency;
  logic                                            pack_en;
  logic           [           1:0][RING_IDX_W-1:0] fetch_idx;
  logic           [           1:0][RING_IDX_W-1:0] done_idx;
  logic           [           1:0]                 done_adv;
  logic           [           1:0]                 running;
  logic                                            err_valid;
  dlp_err_entry_t                                  err;
  logic                                            err_lost;
  int unsigned                                     cycle;
  int unsigned                                     failures;

  dlp_regs u_regs (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .paddr_i                (paddr),
      .psel_i                 (psel),
      .penable_i              (penable),
      .pwrite_i               (pwrite),
      .pwdata_i               (pwdata),
      .pstrb_i                (pstrb),
      .pprot_i                (pprot),
      .pready_o               (pready),
      .prdata_o               (prdata),
      .pslverr_o              (pslverr),
      .irq_hi_o               (irq_hi),
      .irq_lo_o               (irq_lo),
      .irq_err_o              (irq_err),
      .regs_jobq_ring_base_o  (ring_base),
      .regs_jobq_ring_size_o  (ring_size),
      .regs_jobq_ring_clear_o (ring_clear),
      .regs_jobq_db_valid_o   (db_valid),
      .regs_jobq_db_count_o   (db_count),
      .regs_jobq_abort_valid_o(abort_valid),
      .regs_jobq_abort_tag_o  (abort_tag),
      .regs_jobq_oms_offset_o (oms_offset),
      .regs_jobq_mem_latency_o(mem_latency),
      .regs_core_pack_en_o    (pack_en),
      .jobq_regs_fetch_idx_i  (fetch_idx),
      .jobq_regs_done_idx_i   (done_idx),
      .jobq_regs_done_adv_i   (done_adv),
      .jobq_regs_running_i    (running),
      .jobq_regs_err_valid_i  (err_valid),
      .jobq_regs_err_i        (err),
      .jobq_regs_err_lost_i   (err_lost)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check_known(input string name, input logic unknown);
    if (unknown) begin
      $display("dlp_regs reset: %s unknown at cycle %0d after reset", name, cycle);
      failures++;
    end
  endtask

  // the flops start unknown, and the inputs stay idle from the first cycle on
  initial begin
    rst_n     = 1'b0;
    paddr     = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    fetch_idx = '0;
    done_idx  = '0;
    done_adv  = '0;
    running   = '0;
    err_valid = 1'b0;
    err       = '0;
    err_lost  = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    failures = 0;
    for (cycle = 1; cycle <= IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("pready_o", $isunknown(pready));
      check_known("prdata_o", $isunknown(prdata));
      check_known("pslverr_o", $isunknown(pslverr));
      check_known("irq_hi_o", $isunknown(irq_hi));
      check_known("irq_lo_o", $isunknown(irq_lo));
      check_known("irq_err_o", $isunknown(irq_err));
      check_known("regs_jobq_ring_base_o", $isunknown(ring_base));
      check_known("regs_jobq_ring_size_o", $isunknown(ring_size));
      check_known("regs_jobq_ring_clear_o", $isunknown(ring_clear));
      check_known("regs_jobq_db_valid_o", $isunknown(db_valid));
      check_known("regs_jobq_db_count_o", $isunknown(db_count));
      check_known("regs_jobq_abort_valid_o", $isunknown(abort_valid));
      check_known("regs_jobq_abort_tag_o", $isunknown(abort_tag));
      check_known("regs_jobq_oms_offset_o", $isunknown(oms_offset));
      check_known("regs_jobq_mem_latency_o", $isunknown(mem_latency));
      check_known("regs_core_pack_en_o", $isunknown(pack_en));
    end
    if (failures != 0) begin
      $fatal(1, "dlp_regs reset: %0d unknown outputs", failures);
    end
    $display("dlp_regs reset: every output known on each of %0d cycles after reset", IDLE_CYCLES);
    $finish;
  end

endmodule
