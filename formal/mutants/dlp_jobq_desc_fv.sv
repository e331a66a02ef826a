module dlp_jobq_desc_fv
  import dlp_pkg::*;
#(
    localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS),
    localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // registers
    input  logic           [           1:0][AXI_ADDR_W-1:0] regs_jobq_ring_base_i,
    input  logic           [           1:0][RING_IDX_W-1:0] regs_jobq_ring_size_i,
    input  logic           [           1:0]                 regs_jobq_ring_clear_i,
    input  logic           [           1:0]                 regs_jobq_db_valid_i,
    input  logic           [RING_IDX_W-1:0]                 regs_jobq_db_count_i,
    input  logic           [           1:0]                 regs_jobq_abort_valid_i,
    input  logic           [     TAG_W-1:0]                 regs_jobq_abort_tag_i,
    input  logic           [           1:0][  OFFSET_W-1:0] regs_jobq_oms_offset_i,
    input  logic           [ LATENCY_W-1:0]                 regs_jobq_mem_latency_i,
    output logic           [           1:0][RING_IDX_W-1:0] jobq_regs_fetch_idx_o,
    output logic           [           1:0][RING_IDX_W-1:0] jobq_regs_done_idx_o,
    output logic           [           1:0]                 jobq_regs_done_adv_o,
    output logic           [           1:0]                 jobq_regs_running_o,
    output logic                                            jobq_regs_err_valid_o,
    output dlp_err_entry_t                                  jobq_regs_err_o,
    output logic                                            jobq_regs_err_lost_o,

    // code-block tasks, indexed by priority
    output logic         [1:0] jobq_rrec_task_valid_o,
    input  logic         [1:0] jobq_rrec_task_ready_i,
    output dlp_cb_task_t [1:0] jobq_rrec_task_o,

    // code-block completions
    input  logic         [1:0] out_jobq_cb_done_valid_i,
    output logic         [1:0] out_jobq_cb_done_ready_o,
    input  dlp_cb_done_t [1:0] out_jobq_cb_done_i,

    // encode jobs, indexed by priority
    output logic          [1:0] jobq_enc_job_valid_o,
    input  logic          [1:0] enc_jobq_job_ready_i,
    output dlp_enc_job_t  [1:0] jobq_enc_job_o,
    output logic          [1:0] jobq_enc_abort_o,
    input  logic          [1:0] enc_jobq_done_valid_i,
    output logic          [1:0] jobq_enc_done_ready_o,
    input  dlp_enc_done_t [1:0] enc_jobq_done_i,
    output logic                jobq_axi_enc_lo_busy_o,

    // descriptor read client
    output logic         jobq_axi_rd_cmd_valid_o,
    input  logic         axi_jobq_rd_cmd_ready_i,
    output dlp_rd_cmd_t  jobq_axi_rd_cmd_o,
    output logic         jobq_axi_desc_hi_o,
    input  logic         axi_jobq_rd_beat_valid_i,
    output logic         jobq_axi_rd_beat_ready_o,
    input  dlp_rd_beat_t axi_jobq_rd_beat_i,

    // record write client
    output logic         jobq_axi_wr_cmd_valid_o,
    input  logic         axi_jobq_wr_cmd_ready_i,
    output dlp_wr_cmd_t  jobq_axi_wr_cmd_o,
    output logic         jobq_axi_rec_hi_o,
    output logic         jobq_axi_wr_beat_valid_o,
    input  logic         axi_jobq_wr_beat_ready_i,
    output dlp_wr_beat_t jobq_axi_wr_beat_o,
    input  logic         axi_jobq_wr_resp_valid_i,
    input  logic         axi_jobq_wr_resp_err_i,

    // AXI outcome
    input logic        [            1:0][JOBS_LO-1:0] axi_jobq_wr_idle_i,
    input logic                                       axi_jobq_rd_err_valid_i,
    input logic        [RD_CLIENT_W-1:0]              axi_jobq_rd_err_client_i,
    input logic        [ AXI_ADDR_W-1:0]              axi_jobq_rd_err_addr_i,
    input dlp_rd_tag_t                                axi_jobq_rd_err_tag_i,
    input logic                                       axi_jobq_wr_err_valid_i,
    input logic        [WR_CLIENT_W-1:0]              axi_jobq_wr_err_client_i,
    input logic        [  JOB_IDX_W-1:0]              axi_jobq_wr_err_job_i,
    input logic        [ AXI_ADDR_W-1:0]              axi_jobq_wr_err_addr_i
);

  dlp_rd_cmd_t rd_cmd;

  // dlp_axi_rd reads a client's command only in the cycle of its AR grant, which needs its valid
  assign jobq_axi_rd_cmd_o = jobq_axi_rd_cmd_valid_o ? rd_cmd : '0;

  dlp_jobq u_jobq (
      .jobq_axi_rd_cmd_o(rd_cmd),
      .*
  );

endmodule
