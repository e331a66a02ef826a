module dlp_jobq_rings_fv
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ring registers
    input  logic [1:0][AXI_ADDR_W-1:0]               regs_ring_base_i,
    input  logic [1:0][RING_IDX_W-1:0]               regs_ring_size_i,
    input  logic [1:0]                               regs_ring_clear_i,
    input  logic [1:0]                               regs_db_valid_i,
    input  logic [1:0][RING_IDX_W-1:0]               regs_db_count_i,
    input  logic [1:0]                               regs_abort_valid_i,
    input  logic [1:0][     TAG_W-1:0]               regs_abort_tag_i,
    input  logic [1:0][           1:0][OFFSET_W-1:0] regs_oms_offset_i,
    input  logic [1:0][ LATENCY_W-1:0]               regs_mem_latency_i,
    output logic [1:0][RING_IDX_W-1:0]               ring_fetch_idx_o,
    output logic [1:0][RING_IDX_W-1:0]               ring_done_idx_o,
    output logic [1:0]                               ring_done_adv_o,
    output logic [1:0]                               ring_running_o,

    // budget clock of the high ring
    input  logic [1:0] hi_clock_run_i,
    output logic [1:0] clock_run_o,

    // descriptor fetch
    output logic      [1:0]                 fetch_req_o,
    output logic      [1:0][AXI_ADDR_W-1:0] fetch_addr_o,
    output logic      [1:0][BEAT_LEN_W-1:0] fetch_len_o,
    input  logic      [1:0]                 fetch_grant_i,
    input  logic      [1:0]                 desc_valid_i,
    input  dlp_desc_t [1:0]                 desc_i,
    input  logic      [1:0]                 desc_err_i,
    input  logic      [1:0]                 desc_last_i,

    // code-block tasks
    output logic         [1:0] task_valid_o,
    input  logic         [1:0] task_ready_i,
    output dlp_cb_task_t [1:0] task_o,

    // code-block completions
    input logic         [1:0] cb_done_valid_i,
    input dlp_cb_done_t [1:0] cb_done_i,

    // encode jobs
    output logic          [1:0] enc_job_valid_o,
    input  logic          [1:0] enc_job_ready_i,
    output dlp_enc_job_t  [1:0] enc_job_o,
    output logic          [1:0] enc_abort_o,
    input  logic          [1:0] enc_done_valid_i,
    input  dlp_enc_done_t [1:0] enc_done_i,
    output logic          [1:0] enc_busy_o,

    // AXI outcome
    input  logic [1:0][   JOBS_LO-1:0] wr_idle_i,
    input  logic [1:0]                 rd_err_i,
    input  logic [1:0][RING_IDX_W-1:0] rd_err_slot_i,
    input  logic [1:0]                 wr_err_i,
    input  logic [1:0]                 wr_err_enc_i,
    input  logic [1:0][ JOB_IDX_W-1:0] wr_err_job_i,
    output logic [1:0][     TAG_W-1:0] rd_err_tag_o,
    output logic [1:0][     TAG_W-1:0] wr_err_tag_o,

    // job record
    output logic         [1:0]                 rec_req_o,
    output dlp_job_rec_t [1:0]                 rec_o,
    output logic         [1:0][AXI_ADDR_W-1:0] rec_addr_o,
    input  logic         [1:0]                 rec_grant_i,
    input  logic         [1:0]                 rec_issue_i,
    input  logic         [1:0]                 rec_pending_i,
    output logic         [1:0]                 rec_claim_o,
    input  logic         [1:0]                 rec_resp_valid_i,
    input  logic         [1:0]                 rec_resp_err_i,

    // error log events
    output logic           [1:0] log_fetch_valid_o,
    output dlp_err_entry_t [1:0] log_fetch_o,
    output logic           [1:0] log_desc_valid_o,
    output dlp_err_entry_t [1:0] log_desc_o,
    output logic           [1:0] log_abort_valid_o,
    output dlp_err_entry_t [1:0] log_abort_o,
    output logic           [1:0] log_rec_valid_o,
    output dlp_err_entry_t [1:0] log_rec_o,
    output logic           [1:0] log_late_valid_o,
    output dlp_err_entry_t [1:0] log_late_o
);

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    localparam int unsigned RING_JOBS = (ring == PRIO_HI) ? JOBS_HI : JOBS_LO;

    dlp_jobq_ring #(
        .RING_HI(ring == PRIO_HI),
        .JOBS   (RING_JOBS)
    ) u_ring (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .regs_ring_base_i  (regs_ring_base_i[ring]),
        .regs_ring_size_i  (regs_ring_size_i[ring]),
        .regs_ring_clear_i (regs_ring_clear_i[ring]),
        .regs_db_valid_i   (regs_db_valid_i[ring]),
        .regs_db_count_i   (regs_db_count_i[ring]),
        .regs_abort_valid_i(regs_abort_valid_i[ring]),
        .regs_abort_tag_i  (regs_abort_tag_i[ring]),
        .regs_oms_offset_i (regs_oms_offset_i[ring]),
        .regs_mem_latency_i(regs_mem_latency_i[ring]),
        .ring_fetch_idx_o  (ring_fetch_idx_o[ring]),
        .ring_done_idx_o   (ring_done_idx_o[ring]),
        .ring_done_adv_o   (ring_done_adv_o[ring]),
        .ring_running_o    (ring_running_o[ring]),
        .hi_clock_run_i    (hi_clock_run_i[ring]),
        .clock_run_o       (clock_run_o[ring]),
        .fetch_req_o       (fetch_req_o[ring]),
        .fetch_addr_o      (fetch_addr_o[ring]),
        .fetch_len_o       (fetch_len_o[ring]),
        .fetch_grant_i     (fetch_grant_i[ring]),
        .desc_valid_i      (desc_valid_i[ring]),
        .desc_i            (desc_i[ring]),
        .desc_err_i        (desc_err_i[ring]),
        .desc_last_i       (desc_last_i[ring]),
        .task_valid_o      (task_valid_o[ring]),
        .task_ready_i      (task_ready_i[ring]),
        .task_o            (task_o[ring]),
        .cb_done_valid_i   (cb_done_valid_i[ring]),
        .cb_done_i         (cb_done_i[ring]),
        .enc_job_valid_o   (enc_job_valid_o[ring]),
        .enc_job_ready_i   (enc_job_ready_i[ring]),
        .enc_job_o         (enc_job_o[ring]),
        .enc_abort_o       (enc_abort_o[ring]),
        .enc_done_valid_i  (enc_done_valid_i[ring]),
        .enc_done_i        (enc_done_i[ring]),
        .enc_busy_o        (enc_busy_o[ring]),
        .wr_idle_i         (wr_idle_i[ring][RING_JOBS-1:0]),
        .rd_err_i          (rd_err_i[ring]),
        .rd_err_slot_i     (rd_err_slot_i[ring]),
        .wr_err_i          (wr_err_i[ring]),
        .wr_err_enc_i      (wr_err_enc_i[ring]),
        .wr_err_job_i      (wr_err_job_i[ring]),
        .rd_err_tag_o      (rd_err_tag_o[ring]),
        .wr_err_tag_o      (wr_err_tag_o[ring]),
        .rec_req_o         (rec_req_o[ring]),
        .rec_o             (rec_o[ring]),
        .rec_addr_o        (rec_addr_o[ring]),
        .rec_grant_i       (rec_grant_i[ring]),
        .rec_issue_i       (rec_issue_i[ring]),
        .rec_pending_i     (rec_pending_i[ring]),
        .rec_claim_o       (rec_claim_o[ring]),
        .rec_resp_valid_i  (rec_resp_valid_i[ring]),
        .rec_resp_err_i    (rec_resp_err_i[ring]),
        .log_fetch_valid_o (log_fetch_valid_o[ring]),
        .log_fetch_o       (log_fetch_o[ring]),
        .log_desc_valid_o  (log_desc_valid_o[ring]),
        .log_desc_o        (log_desc_o[ring]),
        .log_abort_valid_o (log_abort_valid_o[ring]),
        .log_abort_o       (log_abort_o[ring]),
        .log_rec_valid_o   (log_rec_valid_o[ring]),
        .log_rec_o         (log_rec_o[ring]),
        .log_late_valid_o  (log_late_valid_o[ring]),
        .log_late_o        (log_late_o[ring])
    );
  end

endmodule
