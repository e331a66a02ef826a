module dlp_top #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate, 4 KB window
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // AXI4 manager, 512-bit
    output logic [  3:0] m_axi_awid_o,
    output logic [ 31:0] m_axi_awaddr_o,
    output logic [  7:0] m_axi_awlen_o,
    output logic [  2:0] m_axi_awsize_o,
    output logic [  1:0] m_axi_awburst_o,
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output logic [511:0] m_axi_wdata_o,
    output logic [ 63:0] m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    input  logic [  3:0] m_axi_bid_i,
    input  logic [  1:0] m_axi_bresp_i,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o,
    output logic [  3:0] m_axi_arid_o,
    output logic [ 31:0] m_axi_araddr_o,
    output logic [  7:0] m_axi_arlen_o,
    output logic [  2:0] m_axi_arsize_o,
    output logic [  1:0] m_axi_arburst_o,
    output logic         m_axi_arvalid_o,
    input  logic         m_axi_arready_i,
    input  logic [  3:0] m_axi_rid_i,
    input  logic [511:0] m_axi_rdata_i,
    input  logic [  1:0] m_axi_rresp_i,
    input  logic         m_axi_rlast_i,
    input  logic         m_axi_rvalid_i,
    output logic         m_axi_rready_o,

    // interrupts, level, active high
    output logic irq_hi_o,
    output logic irq_lo_o,
    output logic irq_err_o
);

  import dlp_pkg::*;

  localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS);
  localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS);

  // reset
  logic rst_n;

  dlp_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // registers and job queue
  logic           [           1:0][AXI_ADDR_W-1:0] regs_jobq_ring_base;
  logic           [           1:0][RING_IDX_W-1:0] regs_jobq_ring_size;
  logic           [           1:0]                 regs_jobq_ring_clear;
  logic           [           1:0]                 regs_jobq_db_valid;
  logic           [RING_IDX_W-1:0]                 regs_jobq_db_count;
  logic           [           1:0]                 regs_jobq_abort_valid;
  logic           [     TAG_W-1:0]                 regs_jobq_abort_tag;
  logic           [           1:0][  OFFSET_W-1:0] regs_jobq_oms_offset;
  logic           [ LATENCY_W-1:0]                 regs_jobq_mem_latency;
  logic                                            regs_core_pack_en;
  logic           [           1:0][RING_IDX_W-1:0] jobq_regs_fetch_idx;
  logic           [           1:0][RING_IDX_W-1:0] jobq_regs_done_idx;
  logic           [           1:0]                 jobq_regs_done_adv;
  logic           [           1:0]                 jobq_regs_running;
  logic                                            jobq_regs_err_valid;
  dlp_err_entry_t                                  jobq_regs_err;
  logic                                            jobq_regs_err_lost;
  logic           [           1:0][   JOBS_LO-1:0] axi_jobq_wr_idle;

  dlp_regs u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .irq_hi_o(irq_hi_o),
      .irq_lo_o(irq_lo_o),
      .irq_err_o(irq_err_o),
      .regs_jobq_ring_base_o(regs_jobq_ring_base),
      .regs_jobq_ring_size_o(regs_jobq_ring_size),
      .regs_jobq_ring_clear_o(regs_jobq_ring_clear),
      .regs_jobq_db_valid_o(regs_jobq_db_valid),
      .regs_jobq_db_count_o(regs_jobq_db_count),
      .regs_jobq_abort_valid_o(regs_jobq_abort_valid),
      .regs_jobq_abort_tag_o(regs_jobq_abort_tag),
      .regs_jobq_oms_offset_o(regs_jobq_oms_offset),
      .regs_jobq_mem_latency_o(regs_jobq_mem_latency),
      .regs_core_pack_en_o(regs_core_pack_en),
      .jobq_regs_fetch_idx_i(jobq_regs_fetch_idx),
      .jobq_regs_done_idx_i(jobq_regs_done_idx),
      .jobq_regs_done_adv_i(jobq_regs_done_adv),
      .jobq_regs_running_i(jobq_regs_running),
      .jobq_regs_err_valid_i(jobq_regs_err_valid),
      .jobq_regs_err_i(jobq_regs_err),
      .jobq_regs_err_lost_i(jobq_regs_err_lost)
  );

  logic          [            1:0] jobq_rrec_task_valid;
  logic          [            1:0] rrec_jobq_task_ready;
  dlp_cb_task_t  [            1:0] jobq_rrec_task;
  logic          [            1:0] out_jobq_cb_done_valid;
  logic          [            1:0] jobq_out_cb_done_ready;
  dlp_cb_done_t  [            1:0] out_jobq_cb_done;

  // encode jobs
  logic          [            1:0] jobq_enc_job_valid;
  logic          [            1:0] enc_jobq_job_ready;
  dlp_enc_job_t  [            1:0] jobq_enc_job;
  logic          [            1:0] jobq_enc_abort;
  logic          [            1:0] enc_jobq_done_valid;
  logic          [            1:0] jobq_enc_done_ready;
  dlp_enc_done_t [            1:0] enc_jobq_done;
  logic                            jobq_axi_enc_lo_busy;

  logic                            jobq_axi_rd_cmd_valid;
  logic                            axi_jobq_rd_cmd_ready;
  dlp_rd_cmd_t                     jobq_axi_rd_cmd;
  logic                            jobq_axi_desc_hi;
  logic                            axi_jobq_rd_beat_valid;
  logic                            jobq_axi_rd_beat_ready;
  dlp_rd_beat_t                    axi_jobq_rd_beat;
  logic                            jobq_axi_wr_cmd_valid;
  logic                            axi_jobq_wr_cmd_ready;
  dlp_wr_cmd_t                     jobq_axi_wr_cmd;
  logic                            jobq_axi_rec_hi;
  logic                            jobq_axi_wr_beat_valid;
  logic                            axi_jobq_wr_beat_ready;
  dlp_wr_beat_t                    jobq_axi_wr_beat;
  logic                            axi_jobq_wr_resp_valid;
  logic                            axi_jobq_wr_resp_err;

  logic                            axi_jobq_rd_err_valid;
  logic          [RD_CLIENT_W-1:0] axi_jobq_rd_err_client;
  logic          [ AXI_ADDR_W-1:0] axi_jobq_rd_err_addr;
  dlp_rd_tag_t                     axi_jobq_rd_err_tag;
  logic                            axi_jobq_wr_err_valid;
  logic          [WR_CLIENT_W-1:0] axi_jobq_wr_err_client;
  logic          [  JOB_IDX_W-1:0] axi_jobq_wr_err_job;
  logic          [ AXI_ADDR_W-1:0] axi_jobq_wr_err_addr;

  dlp_jobq u_jobq (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .regs_jobq_ring_base_i(regs_jobq_ring_base),
      .regs_jobq_ring_size_i(regs_jobq_ring_size),
      .regs_jobq_ring_clear_i(regs_jobq_ring_clear),
      .regs_jobq_db_valid_i(regs_jobq_db_valid),
      .regs_jobq_db_count_i(regs_jobq_db_count),
      .regs_jobq_abort_valid_i(regs_jobq_abort_valid),
      .regs_jobq_abort_tag_i(regs_jobq_abort_tag),
      .regs_jobq_oms_offset_i(regs_jobq_oms_offset),
      .regs_jobq_mem_latency_i(regs_jobq_mem_latency),
      .jobq_regs_fetch_idx_o(jobq_regs_fetch_idx),
      .jobq_regs_done_idx_o(jobq_regs_done_idx),
      .jobq_regs_done_adv_o(jobq_regs_done_adv),
      .jobq_regs_running_o(jobq_regs_running),
      .jobq_regs_err_valid_o(jobq_regs_err_valid),
      .jobq_regs_err_o(jobq_regs_err),
      .jobq_regs_err_lost_o(jobq_regs_err_lost),
      .jobq_rrec_task_valid_o(jobq_rrec_task_valid),
      .jobq_rrec_task_ready_i(rrec_jobq_task_ready),
      .jobq_rrec_task_o(jobq_rrec_task),
      .out_jobq_cb_done_valid_i(out_jobq_cb_done_valid),
      .out_jobq_cb_done_ready_o(jobq_out_cb_done_ready),
      .out_jobq_cb_done_i(out_jobq_cb_done),
      .jobq_enc_job_valid_o(jobq_enc_job_valid),
      .enc_jobq_job_ready_i(enc_jobq_job_ready),
      .jobq_enc_job_o(jobq_enc_job),
      .jobq_enc_abort_o(jobq_enc_abort),
      .enc_jobq_done_valid_i(enc_jobq_done_valid),
      .jobq_enc_done_ready_o(jobq_enc_done_ready),
      .enc_jobq_done_i(enc_jobq_done),
      .jobq_axi_enc_lo_busy_o(jobq_axi_enc_lo_busy),
      .jobq_axi_rd_cmd_valid_o(jobq_axi_rd_cmd_valid),
      .axi_jobq_rd_cmd_ready_i(axi_jobq_rd_cmd_ready),
      .jobq_axi_rd_cmd_o(jobq_axi_rd_cmd),
      .jobq_axi_desc_hi_o(jobq_axi_desc_hi),
      .axi_jobq_rd_beat_valid_i(axi_jobq_rd_beat_valid),
      .jobq_axi_rd_beat_ready_o(jobq_axi_rd_beat_ready),
      .axi_jobq_rd_beat_i(axi_jobq_rd_beat),
      .jobq_axi_wr_cmd_valid_o(jobq_axi_wr_cmd_valid),
      .axi_jobq_wr_cmd_ready_i(axi_jobq_wr_cmd_ready),
      .jobq_axi_wr_cmd_o(jobq_axi_wr_cmd),
      .jobq_axi_rec_hi_o(jobq_axi_rec_hi),
      .jobq_axi_wr_beat_valid_o(jobq_axi_wr_beat_valid),
      .axi_jobq_wr_beat_ready_i(axi_jobq_wr_beat_ready),
      .jobq_axi_wr_beat_o(jobq_axi_wr_beat),
      .axi_jobq_wr_resp_valid_i(axi_jobq_wr_resp_valid),
      .axi_jobq_wr_resp_err_i(axi_jobq_wr_resp_err),
      .axi_jobq_wr_idle_i(axi_jobq_wr_idle),
      .axi_jobq_rd_err_valid_i(axi_jobq_rd_err_valid),
      .axi_jobq_rd_err_client_i(axi_jobq_rd_err_client),
      .axi_jobq_rd_err_addr_i(axi_jobq_rd_err_addr),
      .axi_jobq_rd_err_tag_i(axi_jobq_rd_err_tag),
      .axi_jobq_wr_err_valid_i(axi_jobq_wr_err_valid),
      .axi_jobq_wr_err_client_i(axi_jobq_wr_err_client),
      .axi_jobq_wr_err_job_i(axi_jobq_wr_err_job),
      .axi_jobq_wr_err_addr_i(axi_jobq_wr_err_addr)
  );

  // HARQ write-backs with AWs still to issue
  logic          [1:0]                harq_axi_wb_open;
  logic          [1:0][JOB_IDX_W-1:0] harq_axi_wb_job;

  // front end
  logic          [1:0]                rrec_axi_llr_cmd_valid;
  logic          [1:0]                axi_rrec_llr_cmd_ready;
  dlp_rd_cmd_t   [1:0]                rrec_axi_llr_cmd;
  logic          [1:0]                axi_rrec_llr_beat_valid;
  logic          [1:0]                rrec_axi_llr_beat_ready;
  dlp_rd_beat_t  [1:0]                axi_rrec_llr_beat;
  logic          [1:0]                harq_axi_rd_cmd_valid;
  logic          [1:0]                axi_harq_rd_cmd_ready;
  dlp_rd_cmd_t   [1:0]                harq_axi_rd_cmd;
  logic          [1:0]                axi_harq_rd_beat_valid;
  logic          [1:0]                harq_axi_rd_beat_ready;
  dlp_rd_beat_t  [1:0]                axi_harq_rd_beat;
  logic          [1:0]                harq_axi_wr_cmd_valid;
  logic          [1:0]                axi_harq_wr_cmd_ready;
  dlp_wr_cmd_t   [1:0]                harq_axi_wr_cmd;
  logic          [1:0]                harq_axi_wr_beat_valid;
  logic          [1:0]                axi_harq_wr_beat_ready;
  dlp_wr_beat_t  [1:0]                harq_axi_wr_beat;
  logic          [1:0]                axi_harq_wr_resp_valid;
  logic          [1:0]                axi_harq_wr_resp_err;

  logic          [1:0]                rrec_core_task_valid;
  logic          [1:0]                core_rrec_task_ready;
  dlp_cb_task_t  [1:0]                rrec_core_task;
  logic                               rrec_core_beat_valid;
  logic                               core_rrec_beat_ready;
  dlp_fin_beat_t                      rrec_core_beat;

  dlp_front u_front (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .jobq_rrec_task_valid_i(jobq_rrec_task_valid),
      .jobq_rrec_task_ready_o(rrec_jobq_task_ready),
      .jobq_rrec_task_i(jobq_rrec_task),
      .rrec_axi_llr_cmd_valid_o(rrec_axi_llr_cmd_valid),
      .rrec_axi_llr_cmd_ready_i(axi_rrec_llr_cmd_ready),
      .rrec_axi_llr_cmd_o(rrec_axi_llr_cmd),
      .axi_rrec_llr_beat_valid_i(axi_rrec_llr_beat_valid),
      .axi_rrec_llr_beat_ready_o(rrec_axi_llr_beat_ready),
      .axi_rrec_llr_beat_i(axi_rrec_llr_beat),
      .harq_axi_rd_cmd_valid_o(harq_axi_rd_cmd_valid),
      .harq_axi_rd_cmd_ready_i(axi_harq_rd_cmd_ready),
      .harq_axi_rd_cmd_o(harq_axi_rd_cmd),
      .axi_harq_rd_beat_valid_i(axi_harq_rd_beat_valid),
      .axi_harq_rd_beat_ready_o(harq_axi_rd_beat_ready),
      .axi_harq_rd_beat_i(axi_harq_rd_beat),
      .harq_axi_wr_cmd_valid_o(harq_axi_wr_cmd_valid),
      .harq_axi_wr_cmd_ready_i(axi_harq_wr_cmd_ready),
      .harq_axi_wr_cmd_o(harq_axi_wr_cmd),
      .harq_axi_wr_beat_valid_o(harq_axi_wr_beat_valid),
      .harq_axi_wr_beat_ready_i(axi_harq_wr_beat_ready),
      .harq_axi_wr_beat_o(harq_axi_wr_beat),
      .axi_harq_wr_resp_valid_i(axi_harq_wr_resp_valid),
      .axi_harq_wr_resp_err_i(axi_harq_wr_resp_err),
      .harq_axi_wb_open_o(harq_axi_wb_open),
      .harq_axi_wb_job_o(harq_axi_wb_job),
      .rrec_core_task_valid_o(rrec_core_task_valid),
      .rrec_core_task_ready_i(core_rrec_task_ready),
      .rrec_core_task_o(rrec_core_task),
      .rrec_core_beat_valid_o(rrec_core_beat_valid),
      .rrec_core_beat_ready_i(core_rrec_beat_ready),
      .rrec_core_beat_o(rrec_core_beat)
  );

  // layered core
  logic          [          1:0] core_out_done_valid;
  logic          [          1:0] out_core_done_ready;
  dlp_dec_done_t [          1:0] core_out_done;
  logic                          out_core_rd_valid;
  logic          [   BANK_W-1:0] out_core_rd_bank;
  logic          [    COL_W-1:0] out_core_rd_col;
  logic          [SEG_IDX_W-1:0] out_core_rd_segment;
  logic                          core_out_rd_valid;
  logic          [    LANES-1:0] core_out_rd_data;
  logic                          out_core_release_valid;
  logic          [   BANK_W-1:0] out_core_release_bank;

  dlp_core #(
      .LANES(LANES)
  ) u_core (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .regs_core_pack_en_i(regs_core_pack_en),
      .rrec_core_task_valid_i(rrec_core_task_valid),
      .rrec_core_task_ready_o(core_rrec_task_ready),
      .rrec_core_task_i(rrec_core_task),
      .rrec_core_beat_valid_i(rrec_core_beat_valid),
      .rrec_core_beat_ready_o(core_rrec_beat_ready),
      .rrec_core_beat_i(rrec_core_beat),
      .core_out_done_valid_o(core_out_done_valid),
      .core_out_done_ready_i(out_core_done_ready),
      .core_out_done_o(core_out_done),
      .out_core_rd_valid_i(out_core_rd_valid),
      .out_core_rd_bank_i(out_core_rd_bank),
      .out_core_rd_col_i(out_core_rd_col),
      .out_core_rd_segment_i(out_core_rd_segment),
      .core_out_rd_valid_o(core_out_rd_valid),
      .core_out_rd_data_o(core_out_rd_data),
      .out_core_release_valid_i(out_core_release_valid),
      .out_core_release_bank_i(out_core_release_bank)
  );

  // output
  logic         [1:0] out_axi_wr_cmd_valid;
  logic         [1:0] axi_out_wr_cmd_ready;
  dlp_wr_cmd_t  [1:0] out_axi_wr_cmd;
  logic         [1:0] out_axi_wr_beat_valid;
  logic         [1:0] axi_out_wr_beat_ready;
  dlp_wr_beat_t [1:0] out_axi_wr_beat;
  logic         [1:0] axi_out_wr_resp_valid;
  logic         [1:0] axi_out_wr_resp_err;

  dlp_out #(
      .LANES(LANES)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .core_out_done_valid_i(core_out_done_valid),
      .core_out_done_ready_o(out_core_done_ready),
      .core_out_done_i(core_out_done),
      .out_core_rd_valid_o(out_core_rd_valid),
      .out_core_rd_bank_o(out_core_rd_bank),
      .out_core_rd_col_o(out_core_rd_col),
      .out_core_rd_segment_o(out_core_rd_segment),
      .core_out_rd_valid_i(core_out_rd_valid),
      .core_out_rd_data_i(core_out_rd_data),
      .out_core_release_valid_o(out_core_release_valid),
      .out_core_release_bank_o(out_core_release_bank),
      .out_axi_wr_cmd_valid_o(out_axi_wr_cmd_valid),
      .out_axi_wr_cmd_ready_i(axi_out_wr_cmd_ready),
      .out_axi_wr_cmd_o(out_axi_wr_cmd),
      .out_axi_wr_beat_valid_o(out_axi_wr_beat_valid),
      .out_axi_wr_beat_ready_i(axi_out_wr_beat_ready),
      .out_axi_wr_beat_o(out_axi_wr_beat),
      .axi_out_wr_resp_valid_i(axi_out_wr_resp_valid),
      .axi_out_wr_resp_err_i(axi_out_wr_resp_err),
      .out_jobq_cb_done_valid_o(out_jobq_cb_done_valid),
      .out_jobq_cb_done_ready_i(jobq_out_cb_done_ready),
      .out_jobq_cb_done_o(out_jobq_cb_done)
  );

  // encoder
  logic         [1:0] enc_axi_rd_cmd_valid;
  logic         [1:0] axi_enc_rd_cmd_ready;
  dlp_rd_cmd_t  [1:0] enc_axi_rd_cmd;
  logic         [1:0] axi_enc_rd_beat_valid;
  logic         [1:0] enc_axi_rd_beat_ready;
  dlp_rd_beat_t [1:0] axi_enc_rd_beat;
  logic         [1:0] enc_axi_wr_cmd_valid;
  logic         [1:0] axi_enc_wr_cmd_ready;
  dlp_wr_cmd_t  [1:0] enc_axi_wr_cmd;
  logic         [1:0] enc_axi_wr_beat_valid;
  logic         [1:0] axi_enc_wr_beat_ready;
  dlp_wr_beat_t [1:0] enc_axi_wr_beat;
  logic         [1:0] axi_enc_wr_resp_valid;
  logic         [1:0] axi_enc_wr_resp_err;

  dlp_enc u_enc (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .jobq_enc_job_valid_i(jobq_enc_job_valid),
      .enc_jobq_job_ready_o(enc_jobq_job_ready),
      .jobq_enc_job_i(jobq_enc_job),
      .jobq_enc_abort_i(jobq_enc_abort),
      .enc_jobq_done_valid_o(enc_jobq_done_valid),
      .jobq_enc_done_ready_i(jobq_enc_done_ready),
      .enc_jobq_done_o(enc_jobq_done),
      .enc_axi_rd_cmd_valid_o(enc_axi_rd_cmd_valid),
      .axi_enc_rd_cmd_ready_i(axi_enc_rd_cmd_ready),
      .enc_axi_rd_cmd_o(enc_axi_rd_cmd),
      .axi_enc_rd_beat_valid_i(axi_enc_rd_beat_valid),
      .enc_axi_rd_beat_ready_o(enc_axi_rd_beat_ready),
      .axi_enc_rd_beat_i(axi_enc_rd_beat),
      .enc_axi_wr_cmd_valid_o(enc_axi_wr_cmd_valid),
      .axi_enc_wr_cmd_ready_i(axi_enc_wr_cmd_ready),
      .enc_axi_wr_cmd_o(enc_axi_wr_cmd),
      .enc_axi_wr_beat_valid_o(enc_axi_wr_beat_valid),
      .axi_enc_wr_beat_ready_i(axi_enc_wr_beat_ready),
      .enc_axi_wr_beat_o(enc_axi_wr_beat),
      .axi_enc_wr_resp_valid_i(axi_enc_wr_resp_valid),
      .axi_enc_wr_resp_err_i(axi_enc_wr_resp_err)
  );

  // AXI read clients
  logic         [RD_CLIENTS-1:0] client_axi_rd_cmd_valid;
  logic         [RD_CLIENTS-1:0] axi_client_rd_cmd_ready;
  dlp_rd_cmd_t  [RD_CLIENTS-1:0] client_axi_rd_cmd;
  logic         [RD_CLIENTS-1:0] axi_client_rd_beat_valid;
  logic         [RD_CLIENTS-1:0] client_axi_rd_beat_ready;
  dlp_rd_beat_t [RD_CLIENTS-1:0] axi_client_rd_beat;

  always_comb begin
    client_axi_rd_cmd_valid = '0;
    client_axi_rd_cmd = '0;
    client_axi_rd_beat_ready = '0;

    client_axi_rd_cmd_valid[RD_DESC] = jobq_axi_rd_cmd_valid;
    client_axi_rd_cmd[RD_DESC] = jobq_axi_rd_cmd;
    client_axi_rd_beat_ready[RD_DESC] = jobq_axi_rd_beat_ready;

    client_axi_rd_cmd_valid[RD_LLR_LO] = rrec_axi_llr_cmd_valid[PRIO_LO];
    client_axi_rd_cmd[RD_LLR_LO] = rrec_axi_llr_cmd[PRIO_LO];
    client_axi_rd_beat_ready[RD_LLR_LO] = rrec_axi_llr_beat_ready[PRIO_LO];
    client_axi_rd_cmd_valid[RD_LLR_HI] = rrec_axi_llr_cmd_valid[PRIO_HI];
    client_axi_rd_cmd[RD_LLR_HI] = rrec_axi_llr_cmd[PRIO_HI];
    client_axi_rd_beat_ready[RD_LLR_HI] = rrec_axi_llr_beat_ready[PRIO_HI];

    client_axi_rd_cmd_valid[RD_HARQ_LO] = harq_axi_rd_cmd_valid[PRIO_LO];
    client_axi_rd_cmd[RD_HARQ_LO] = harq_axi_rd_cmd[PRIO_LO];
    client_axi_rd_beat_ready[RD_HARQ_LO] = harq_axi_rd_beat_ready[PRIO_LO];
    client_axi_rd_cmd_valid[RD_HARQ_HI] = harq_axi_rd_cmd_valid[PRIO_HI];
    client_axi_rd_cmd[RD_HARQ_HI] = harq_axi_rd_cmd[PRIO_HI];
    client_axi_rd_beat_ready[RD_HARQ_HI] = harq_axi_rd_beat_ready[PRIO_HI];

    client_axi_rd_cmd_valid[RD_ENC_LO] = enc_axi_rd_cmd_valid[PRIO_LO];
    client_axi_rd_cmd[RD_ENC_LO] = enc_axi_rd_cmd[PRIO_LO];
    client_axi_rd_beat_ready[RD_ENC_LO] = enc_axi_rd_beat_ready[PRIO_LO];
    client_axi_rd_cmd_valid[RD_ENC_HI] = enc_axi_rd_cmd_valid[PRIO_HI];
    client_axi_rd_cmd[RD_ENC_HI] = enc_axi_rd_cmd[PRIO_HI];
    client_axi_rd_beat_ready[RD_ENC_HI] = enc_axi_rd_beat_ready[PRIO_HI];
  end

  assign axi_jobq_rd_cmd_ready = axi_client_rd_cmd_ready[RD_DESC];
  assign axi_jobq_rd_beat_valid = axi_client_rd_beat_valid[RD_DESC];
  assign axi_jobq_rd_beat = axi_client_rd_beat[RD_DESC];

  assign axi_rrec_llr_cmd_ready = {
    axi_client_rd_cmd_ready[RD_LLR_HI], axi_client_rd_cmd_ready[RD_LLR_LO]
  };
  assign axi_rrec_llr_beat_valid = {
    axi_client_rd_beat_valid[RD_LLR_HI], axi_client_rd_beat_valid[RD_LLR_LO]
  };
  assign axi_rrec_llr_beat = {axi_client_rd_beat[RD_LLR_HI], axi_client_rd_beat[RD_LLR_LO]};

  assign axi_harq_rd_cmd_ready = {
    axi_client_rd_cmd_ready[RD_HARQ_HI], axi_client_rd_cmd_ready[RD_HARQ_LO]
  };
  assign axi_harq_rd_beat_valid = {
    axi_client_rd_beat_valid[RD_HARQ_HI], axi_client_rd_beat_valid[RD_HARQ_LO]
  };
  assign axi_harq_rd_beat = {axi_client_rd_beat[RD_HARQ_HI], axi_client_rd_beat[RD_HARQ_LO]};

  assign axi_enc_rd_cmd_ready = {
    axi_client_rd_cmd_ready[RD_ENC_HI], axi_client_rd_cmd_ready[RD_ENC_LO]
  };
  assign axi_enc_rd_beat_valid = {
    axi_client_rd_beat_valid[RD_ENC_HI], axi_client_rd_beat_valid[RD_ENC_LO]
  };
  assign axi_enc_rd_beat = {axi_client_rd_beat[RD_ENC_HI], axi_client_rd_beat[RD_ENC_LO]};

  // AXI write clients
  logic         [WR_CLIENTS-1:0] client_axi_wr_cmd_valid;
  logic         [WR_CLIENTS-1:0] axi_client_wr_cmd_ready;
  dlp_wr_cmd_t  [WR_CLIENTS-1:0] client_axi_wr_cmd;
  logic         [WR_CLIENTS-1:0] client_axi_wr_beat_valid;
  logic         [WR_CLIENTS-1:0] axi_client_wr_beat_ready;
  dlp_wr_beat_t [WR_CLIENTS-1:0] client_axi_wr_beat;
  logic         [WR_CLIENTS-1:0] axi_client_wr_resp_valid;
  logic         [WR_CLIENTS-1:0] axi_client_wr_resp_err;

  always_comb begin
    client_axi_wr_cmd_valid = '0;
    client_axi_wr_cmd = '0;
    client_axi_wr_beat_valid = '0;
    client_axi_wr_beat = '0;

    client_axi_wr_cmd_valid[WR_REC] = jobq_axi_wr_cmd_valid;
    client_axi_wr_cmd[WR_REC] = jobq_axi_wr_cmd;
    client_axi_wr_beat_valid[WR_REC] = jobq_axi_wr_beat_valid;
    client_axi_wr_beat[WR_REC] = jobq_axi_wr_beat;

    client_axi_wr_cmd_valid[WR_HARQ_LO] = harq_axi_wr_cmd_valid[PRIO_LO];
    client_axi_wr_cmd[WR_HARQ_LO] = harq_axi_wr_cmd[PRIO_LO];
    client_axi_wr_beat_valid[WR_HARQ_LO] = harq_axi_wr_beat_valid[PRIO_LO];
    client_axi_wr_beat[WR_HARQ_LO] = harq_axi_wr_beat[PRIO_LO];
    client_axi_wr_cmd_valid[WR_HARQ_HI] = harq_axi_wr_cmd_valid[PRIO_HI];
    client_axi_wr_cmd[WR_HARQ_HI] = harq_axi_wr_cmd[PRIO_HI];
    client_axi_wr_beat_valid[WR_HARQ_HI] = harq_axi_wr_beat_valid[PRIO_HI];
    client_axi_wr_beat[WR_HARQ_HI] = harq_axi_wr_beat[PRIO_HI];

    client_axi_wr_cmd_valid[WR_OUT_LO] = out_axi_wr_cmd_valid[PRIO_LO];
    client_axi_wr_cmd[WR_OUT_LO] = out_axi_wr_cmd[PRIO_LO];
    client_axi_wr_beat_valid[WR_OUT_LO] = out_axi_wr_beat_valid[PRIO_LO];
    client_axi_wr_beat[WR_OUT_LO] = out_axi_wr_beat[PRIO_LO];
    client_axi_wr_cmd_valid[WR_OUT_HI] = out_axi_wr_cmd_valid[PRIO_HI];
    client_axi_wr_cmd[WR_OUT_HI] = out_axi_wr_cmd[PRIO_HI];
    client_axi_wr_beat_valid[WR_OUT_HI] = out_axi_wr_beat_valid[PRIO_HI];
    client_axi_wr_beat[WR_OUT_HI] = out_axi_wr_beat[PRIO_HI];

    client_axi_wr_cmd_valid[WR_ENC_LO] = enc_axi_wr_cmd_valid[PRIO_LO];
    client_axi_wr_cmd[WR_ENC_LO] = enc_axi_wr_cmd[PRIO_LO];
    client_axi_wr_beat_valid[WR_ENC_LO] = enc_axi_wr_beat_valid[PRIO_LO];
    client_axi_wr_beat[WR_ENC_LO] = enc_axi_wr_beat[PRIO_LO];
    client_axi_wr_cmd_valid[WR_ENC_HI] = enc_axi_wr_cmd_valid[PRIO_HI];
    client_axi_wr_cmd[WR_ENC_HI] = enc_axi_wr_cmd[PRIO_HI];
    client_axi_wr_beat_valid[WR_ENC_HI] = enc_axi_wr_beat_valid[PRIO_HI];
    client_axi_wr_beat[WR_ENC_HI] = enc_axi_wr_beat[PRIO_HI];
  end

  assign axi_jobq_wr_cmd_ready = axi_client_wr_cmd_ready[WR_REC];
  assign axi_jobq_wr_beat_ready = axi_client_wr_beat_ready[WR_REC];
  assign axi_jobq_wr_resp_valid = axi_client_wr_resp_valid[WR_REC];
  assign axi_jobq_wr_resp_err = axi_client_wr_resp_err[WR_REC];

  assign axi_harq_wr_cmd_ready = {
    axi_client_wr_cmd_ready[WR_HARQ_HI], axi_client_wr_cmd_ready[WR_HARQ_LO]
  };
  assign axi_harq_wr_beat_ready = {
    axi_client_wr_beat_ready[WR_HARQ_HI], axi_client_wr_beat_ready[WR_HARQ_LO]
  };
  assign axi_harq_wr_resp_valid = {
    axi_client_wr_resp_valid[WR_HARQ_HI], axi_client_wr_resp_valid[WR_HARQ_LO]
  };
  assign axi_harq_wr_resp_err = {
    axi_client_wr_resp_err[WR_HARQ_HI], axi_client_wr_resp_err[WR_HARQ_LO]
  };

  assign axi_out_wr_cmd_ready = {
    axi_client_wr_cmd_ready[WR_OUT_HI], axi_client_wr_cmd_ready[WR_OUT_LO]
  };
  assign axi_out_wr_beat_ready = {
    axi_client_wr_beat_ready[WR_OUT_HI], axi_client_wr_beat_ready[WR_OUT_LO]
  };
  assign axi_out_wr_resp_valid = {
    axi_client_wr_resp_valid[WR_OUT_HI], axi_client_wr_resp_valid[WR_OUT_LO]
  };
  assign axi_out_wr_resp_err = {
    axi_client_wr_resp_err[WR_OUT_HI], axi_client_wr_resp_err[WR_OUT_LO]
  };

  assign axi_enc_wr_cmd_ready = {
    axi_client_wr_cmd_ready[WR_ENC_HI], axi_client_wr_cmd_ready[WR_ENC_LO]
  };
  assign axi_enc_wr_beat_ready = {
    axi_client_wr_beat_ready[WR_ENC_HI], axi_client_wr_beat_ready[WR_ENC_LO]
  };
  assign axi_enc_wr_resp_valid = {
    axi_client_wr_resp_valid[WR_ENC_HI], axi_client_wr_resp_valid[WR_ENC_LO]
  };
  assign axi_enc_wr_resp_err = {
    axi_client_wr_resp_err[WR_ENC_HI], axi_client_wr_resp_err[WR_ENC_LO]
  };

  dlp_axi u_axi (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .client_axi_rd_cmd_valid_i(client_axi_rd_cmd_valid),
      .axi_client_rd_cmd_ready_o(axi_client_rd_cmd_ready),
      .client_axi_rd_cmd_i(client_axi_rd_cmd),
      .axi_client_rd_beat_valid_o(axi_client_rd_beat_valid),
      .client_axi_rd_beat_ready_i(client_axi_rd_beat_ready),
      .axi_client_rd_beat_o(axi_client_rd_beat),
      .jobq_axi_desc_hi_i(jobq_axi_desc_hi),
      .jobq_axi_enc_lo_busy_i(jobq_axi_enc_lo_busy),
      .client_axi_wr_cmd_valid_i(client_axi_wr_cmd_valid),
      .axi_client_wr_cmd_ready_o(axi_client_wr_cmd_ready),
      .client_axi_wr_cmd_i(client_axi_wr_cmd),
      .client_axi_wr_beat_valid_i(client_axi_wr_beat_valid),
      .axi_client_wr_beat_ready_o(axi_client_wr_beat_ready),
      .client_axi_wr_beat_i(client_axi_wr_beat),
      .axi_client_wr_resp_valid_o(axi_client_wr_resp_valid),
      .axi_client_wr_resp_err_o(axi_client_wr_resp_err),
      .jobq_axi_rec_hi_i(jobq_axi_rec_hi),
      .harq_axi_wb_open_i(harq_axi_wb_open),
      .harq_axi_wb_job_i(harq_axi_wb_job),
      .axi_jobq_wr_idle_o(axi_jobq_wr_idle),
      .axi_jobq_rd_err_valid_o(axi_jobq_rd_err_valid),
      .axi_jobq_rd_err_client_o(axi_jobq_rd_err_client),
      .axi_jobq_rd_err_addr_o(axi_jobq_rd_err_addr),
      .axi_jobq_rd_err_tag_o(axi_jobq_rd_err_tag),
      .axi_jobq_wr_err_valid_o(axi_jobq_wr_err_valid),
      .axi_jobq_wr_err_client_o(axi_jobq_wr_err_client),
      .axi_jobq_wr_err_job_o(axi_jobq_wr_err_job),
      .axi_jobq_wr_err_addr_o(axi_jobq_wr_err_addr)
  );

endmodule
