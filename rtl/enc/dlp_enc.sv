module dlp_enc
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // jobs, one per ring at a time
    input  logic         [1:0] jobq_enc_job_valid_i,
    output logic         [1:0] enc_jobq_job_ready_o,
    input  dlp_enc_job_t [1:0] jobq_enc_job_i,

    // abort, held from the abort until the done handshake
    input logic [1:0] jobq_enc_abort_i,

    // job end, after the last write response of the job
    output logic          [1:0] enc_jobq_done_valid_o,
    input  logic          [1:0] jobq_enc_done_ready_i,
    output dlp_enc_done_t [1:0] enc_jobq_done_o,

    // AXI read clients
    output logic         [1:0] enc_axi_rd_cmd_valid_o,
    input  logic         [1:0] axi_enc_rd_cmd_ready_i,
    output dlp_rd_cmd_t  [1:0] enc_axi_rd_cmd_o,
    input  logic         [1:0] axi_enc_rd_beat_valid_i,
    output logic         [1:0] enc_axi_rd_beat_ready_o,
    input  dlp_rd_beat_t [1:0] axi_enc_rd_beat_i,

    // AXI write clients
    output logic         [1:0] enc_axi_wr_cmd_valid_o,
    input  logic         [1:0] axi_enc_wr_cmd_ready_i,
    output dlp_wr_cmd_t  [1:0] enc_axi_wr_cmd_o,
    output logic         [1:0] enc_axi_wr_beat_valid_o,
    input  logic         [1:0] axi_enc_wr_beat_ready_i,
    output dlp_wr_beat_t [1:0] enc_axi_wr_beat_o,
    input  logic         [1:0] axi_enc_wr_resp_valid_i,
    input  logic         [1:0] axi_enc_wr_resp_err_i
);

  // A ring takes its next job only after the done of the previous one, which comes later
  // than the code stage's own job_end.
  logic [1:0] job_busy_q;
  logic [1:0] code_job_valid;
  logic [1:0] code_job_ready;
  logic [1:0] code_abort;
  logic [1:0] rate_write_error;

  assign code_job_valid = jobq_enc_job_valid_i & ~job_busy_q;
  assign enc_jobq_job_ready_o = code_job_ready & ~job_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (jobq_enc_job_valid_i[ring] && enc_jobq_job_ready_o[ring]) begin
          job_busy_q[ring] <= 1'b1;
        end else if (enc_jobq_done_valid_o[ring] && jobq_enc_done_ready_i[ring]) begin
          job_busy_q[ring] <= 1'b0;
        end
      end
    end
  end

  // a write error stops the job like an abort, at the next code block
  assign code_abort = jobq_enc_abort_i | rate_write_error;

  logic [1:0] code_rate_cb_valid;
  logic [1:0] code_rate_cb_ready;
  dlp_enc_cb_t [1:0] code_rate_cb;
  logic rate_code_rd_valid;
  logic [ENC_BUF_W-1:0] rate_code_rd_buffer;
  logic [COL_W-1:0] rate_code_rd_col;
  logic [LANES-1:0] code_rate_rd_data;
  logic rate_code_free_valid;
  logic [ENC_BUF_W-1:0] rate_code_free_buffer;

  dlp_enc_code u_code (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .job_valid_i            (code_job_valid),
      .job_ready_o            (code_job_ready),
      .job_i                  (jobq_enc_job_i),
      .abort_i                (code_abort),
      .enc_axi_rd_cmd_valid_o (enc_axi_rd_cmd_valid_o),
      .axi_enc_rd_cmd_ready_i (axi_enc_rd_cmd_ready_i),
      .enc_axi_rd_cmd_o       (enc_axi_rd_cmd_o),
      .axi_enc_rd_beat_valid_i(axi_enc_rd_beat_valid_i),
      .enc_axi_rd_beat_ready_o(enc_axi_rd_beat_ready_o),
      .axi_enc_rd_beat_i      (axi_enc_rd_beat_i),
      .code_rate_cb_valid_o   (code_rate_cb_valid),
      .code_rate_cb_ready_i   (code_rate_cb_ready),
      .code_rate_cb_o         (code_rate_cb),
      .rate_code_rd_valid_i   (rate_code_rd_valid),
      .rate_code_rd_buffer_i  (rate_code_rd_buffer),
      .rate_code_rd_col_i     (rate_code_rd_col),
      .code_rate_rd_data_o    (code_rate_rd_data),
      .rate_code_free_valid_i (rate_code_free_valid),
      .rate_code_free_buffer_i(rate_code_free_buffer)
  );

  dlp_enc_rate u_rate (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .code_rate_cb_valid_i   (code_rate_cb_valid),
      .code_rate_cb_ready_o   (code_rate_cb_ready),
      .code_rate_cb_i         (code_rate_cb),
      .rate_code_rd_valid_o   (rate_code_rd_valid),
      .rate_code_rd_buffer_o  (rate_code_rd_buffer),
      .rate_code_rd_col_o     (rate_code_rd_col),
      .code_rate_rd_data_i    (code_rate_rd_data),
      .rate_code_free_valid_o (rate_code_free_valid),
      .rate_code_free_buffer_o(rate_code_free_buffer),
      .enc_jobq_done_valid_o  (enc_jobq_done_valid_o),
      .jobq_enc_done_ready_i  (jobq_enc_done_ready_i),
      .enc_jobq_done_o        (enc_jobq_done_o),
      .rate_write_error_o     (rate_write_error),
      .enc_axi_wr_cmd_valid_o (enc_axi_wr_cmd_valid_o),
      .axi_enc_wr_cmd_ready_i (axi_enc_wr_cmd_ready_i),
      .enc_axi_wr_cmd_o       (enc_axi_wr_cmd_o),
      .enc_axi_wr_beat_valid_o(enc_axi_wr_beat_valid_o),
      .axi_enc_wr_beat_ready_i(axi_enc_wr_beat_ready_i),
      .enc_axi_wr_beat_o      (enc_axi_wr_beat_o),
      .axi_enc_wr_resp_valid_i(axi_enc_wr_resp_valid_i),
      .axi_enc_wr_resp_err_i  (axi_enc_wr_resp_err_i)
  );

endmodule
