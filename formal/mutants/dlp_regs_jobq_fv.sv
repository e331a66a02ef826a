module dlp_regs_jobq_fv
  import dlp_pkg::*;
#(
    localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS),
    localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 and interrupts of dlp_regs
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,
    output logic                  irq_hi_o,
    output logic                  irq_lo_o,
    output logic                  irq_err_o,

    // every port of dlp_jobq but those of dlp_regs
    output logic          [            1:0]              jobq_rrec_task_valid_o,
    input  logic          [            1:0]              jobq_rrec_task_ready_i,
    output dlp_cb_task_t  [            1:0]              jobq_rrec_task_o,
    input  logic          [            1:0]              out_jobq_cb_done_valid_i,
    output logic          [            1:0]              out_jobq_cb_done_ready_o,
    input  dlp_cb_done_t  [            1:0]              out_jobq_cb_done_i,
    output logic          [            1:0]              jobq_enc_job_valid_o,
    input  logic          [            1:0]              enc_jobq_job_ready_i,
    output dlp_enc_job_t  [            1:0]              jobq_enc_job_o,
    output logic          [            1:0]              jobq_enc_abort_o,
    input  logic          [            1:0]              enc_jobq_done_valid_i,
    output logic          [            1:0]              jobq_enc_done_ready_o,
    input  dlp_enc_done_t [            1:0]              enc_jobq_done_i,
    output logic                                         jobq_axi_enc_lo_busy_o,
    output logic                                         jobq_axi_rd_cmd_valid_o,
    input  logic                                         axi_jobq_rd_cmd_ready_i,
    output dlp_rd_cmd_t                                  jobq_axi_rd_cmd_o,
    output logic                                         jobq_axi_desc_hi_o,
    input  logic                                         axi_jobq_rd_beat_valid_i,
    output logic                                         jobq_axi_rd_beat_ready_o,
    input  dlp_rd_beat_t                                 axi_jobq_rd_beat_i,
    output logic                                         jobq_axi_wr_cmd_valid_o,
    input  logic                                         axi_jobq_wr_cmd_ready_i,
    output dlp_wr_cmd_t                                  jobq_axi_wr_cmd_o,
    output logic                                         jobq_axi_rec_hi_o,
    output logic                                         jobq_axi_wr_beat_valid_o,
    input  logic                                         axi_jobq_wr_beat_ready_i,
    output dlp_wr_beat_t                                 jobq_axi_wr_beat_o,
    input  logic                                         axi_jobq_wr_resp_valid_i,
    input  logic                                         axi_jobq_wr_resp_err_i,
    input  logic          [            1:0][JOBS_LO-1:0] axi_jobq_wr_idle_i,
    input  logic                                         axi_jobq_rd_err_valid_i,
    input  logic          [RD_CLIENT_W-1:0]              axi_jobq_rd_err_client_i,
    input  logic          [ AXI_ADDR_W-1:0]              axi_jobq_rd_err_addr_i,
    input  dlp_rd_tag_t                                  axi_jobq_rd_err_tag_i,
    input  logic                                         axi_jobq_wr_err_valid_i,
    input  logic          [WR_CLIENT_W-1:0]              axi_jobq_wr_err_client_i,
    input  logic          [  JOB_IDX_W-1:0]              axi_jobq_wr_err_job_i,
    input  logic          [ AXI_ADDR_W-1:0]              axi_jobq_wr_err_addr_i
);

  logic           [           1:0][AXI_ADDR_W-1:0] regs_jobq_ring_base;
  logic           [           1:0][RING_IDX_W-1:0] regs_jobq_ring_size;
  logic           [           1:0]                 regs_jobq_ring_clear;
  logic           [           1:0]                 regs_jobq_db_valid;
  logic           [RING_IDX_W-1:0]                 regs_jobq_db_count;
  logic           [           1:0]                 regs_jobq_abort_valid;
  logic           [     TAG_W-1:0]                 regs_jobq_abort_tag;
  logic           [           1:0][  OFFSET_W-1:0] regs_jobq_oms_offset;
  logic           [ LATENCY_W-1:0]                 regs_jobq_mem_latency;
  logic           [           1:0][RING_IDX_W-1:0] jobq_regs_fetch_idx;
  logic           [           1:0][RING_IDX_W-1:0] jobq_regs_done_idx;
  logic           [           1:0]                 jobq_regs_done_adv;
  logic           [           1:0]                 jobq_regs_running;
  logic                                            jobq_regs_err_valid;
  dlp_err_entry_t                                  jobq_regs_err;
  logic                                            jobq_regs_err_lost;

  dlp_regs u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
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
      .regs_core_pack_en_o    (),
      .jobq_regs_fetch_idx_i(jobq_regs_fetch_idx),
      .jobq_regs_done_idx_i(jobq_regs_done_idx),
      .jobq_regs_done_adv_i(jobq_regs_done_adv),
      .jobq_regs_running_i(jobq_regs_running),
      .jobq_regs_err_valid_i(jobq_regs_err_valid),
      .jobq_regs_err_i(jobq_regs_err),
      .jobq_regs_err_lost_i(jobq_regs_err_lost)
  );

  dlp_jobq u_jobq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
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
      .jobq_rrec_task_valid_o(jobq_rrec_task_valid_o),
      .jobq_rrec_task_ready_i(jobq_rrec_task_ready_i),
      .jobq_rrec_task_o(jobq_rrec_task_o),
      .out_jobq_cb_done_valid_i(out_jobq_cb_done_valid_i),
      .out_jobq_cb_done_ready_o(out_jobq_cb_done_ready_o),
      .out_jobq_cb_done_i(out_jobq_cb_done_i),
      .jobq_enc_job_valid_o(jobq_enc_job_valid_o),
      .enc_jobq_job_ready_i(enc_jobq_job_ready_i),
      .jobq_enc_job_o(jobq_enc_job_o),
      .jobq_enc_abort_o(jobq_enc_abort_o),
      .enc_jobq_done_valid_i(enc_jobq_done_valid_i),
      .jobq_enc_done_ready_o(jobq_enc_done_ready_o),
      .enc_jobq_done_i(enc_jobq_done_i),
      .jobq_axi_enc_lo_busy_o(jobq_axi_enc_lo_busy_o),
      .jobq_axi_rd_cmd_valid_o(jobq_axi_rd_cmd_valid_o),
      .axi_jobq_rd_cmd_ready_i(axi_jobq_rd_cmd_ready_i),
      .jobq_axi_rd_cmd_o(jobq_axi_rd_cmd_o),
      .jobq_axi_desc_hi_o(jobq_axi_desc_hi_o),
      .axi_jobq_rd_beat_valid_i(axi_jobq_rd_beat_valid_i),
      .jobq_axi_rd_beat_ready_o(jobq_axi_rd_beat_ready_o),
      .axi_jobq_rd_beat_i(axi_jobq_rd_beat_i),
      .jobq_axi_wr_cmd_valid_o(jobq_axi_wr_cmd_valid_o),
      .axi_jobq_wr_cmd_ready_i(axi_jobq_wr_cmd_ready_i),
      .jobq_axi_wr_cmd_o(jobq_axi_wr_cmd_o),
      .jobq_axi_rec_hi_o(jobq_axi_rec_hi_o),
      .jobq_axi_wr_beat_valid_o(jobq_axi_wr_beat_valid_o),
      .axi_jobq_wr_beat_ready_i(axi_jobq_wr_beat_ready_i),
      .jobq_axi_wr_beat_o(jobq_axi_wr_beat_o),
      .axi_jobq_wr_resp_valid_i(axi_jobq_wr_resp_valid_i),
      .axi_jobq_wr_resp_err_i(axi_jobq_wr_resp_err_i),
      .axi_jobq_wr_idle_i(axi_jobq_wr_idle_i),
      .axi_jobq_rd_err_valid_i(axi_jobq_rd_err_valid_i),
      .axi_jobq_rd_err_client_i(axi_jobq_rd_err_client_i),
      .axi_jobq_rd_err_addr_i(axi_jobq_rd_err_addr_i),
      .axi_jobq_rd_err_tag_i(axi_jobq_rd_err_tag_i),
      .axi_jobq_wr_err_valid_i(axi_jobq_wr_err_valid_i),
      .axi_jobq_wr_err_client_i(axi_jobq_wr_err_client_i),
      .axi_jobq_wr_err_job_i(axi_jobq_wr_err_job_i),
      .axi_jobq_wr_err_addr_i(axi_jobq_wr_err_addr_i)
  );

endmodule
