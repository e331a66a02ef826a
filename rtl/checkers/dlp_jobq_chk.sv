module dlp_jobq_chk
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [RING_IDX_W-1:0] regs_ring_size_i,
    input logic                          regs_ring_clear_i,
    input logic                          rec_grant_i,
    input logic                          rec_resp_valid_i,
    input logic                          ring_done_adv_o,
    input logic         [RING_IDX_W-1:0] ring_done_idx_o,
    input logic                          done_valid_i,
    input logic                          done_rec_issued_i,
    input logic                          done_started_i,
    input logic                          done_encode_i,
    input logic                          done_ended_i,
    input logic                          done_idle_i,
    input logic                          done_drained_i,
    input logic         [RING_IDX_W-1:0] done_slot_i,
    input logic                          task_valid_o,
    input logic                          task_ready_i,
    input dlp_cb_task_t                  task_o,

    // job table
    input logic       fetch_grant_i,
    input logic       alloc_valid_i,
    input logic [3:0] job_valid_i,
    input logic [3:0] cb_done_hit_i,
    input logic       cb_done_valid_i,
    input logic [2:0] dec_inflight_i,

    // job starts
    input logic        start_i,
    input logic        start_fence_i,
    input logic [15:0] fetch_pos_i,
    input logic [15:0] disp_pos_i,
    input logic [15:0] done_pos_i,

    // encoder
    input logic          enc_job_valid_o,
    input logic          enc_job_ready_i,
    input dlp_enc_job_t  enc_job_o,
    input logic          enc_abort_o,
    input logic          enc_done_valid_i,
    input dlp_enc_done_t enc_done_i
);

  // slots complete in order
  logic [RING_IDX_W-1:0] expect_idx_q;
  logic record_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_idx_q  <= '0;
      record_open_q <= 1'b0;
    end else begin
      if (rec_grant_i) begin
        record_open_q <= 1'b1;
      end else if (rec_resp_valid_i) begin
        record_open_q <= 1'b0;
      end
      if (ring_done_adv_o) begin
        expect_idx_q <= (expect_idx_q + 1'b1 == regs_ring_size_i) ? '0 : expect_idx_q + 1'b1;
      end else if (regs_ring_clear_i) begin
        expect_idx_q <= '0;
      end
    end
  end

  a_record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_grant_i |-> done_valid_i && !done_rec_issued_i && done_slot_i == expect_idx_q);
  a_record_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_grant_i && done_started_i |-> (done_encode_i ? done_ended_i
      : done_idle_i && done_drained_i));
  a_one_record_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_grant_i |-> !record_open_q);

  // completion on the write response
  a_done_on_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_done_adv_o |-> rec_resp_valid_i && record_open_q && done_rec_issued_i);
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_resp_valid_i |-> record_open_q);
  a_done_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_done_idx_o == expect_idx_q);

  // code-block order
  logic [CB_W-1:0] expect_cb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_cb_q <= '0;
    end else if (task_valid_o && task_ready_i) begin
      expect_cb_q <= task_o.last_cb ? '0 : task_o.cb_index + 1'b1;
    end
  end

  a_first_cb_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_valid_o && task_o.first_cb |-> task_o.cb_index == '0);
  a_cb_index_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_valid_o && !task_o.first_cb |-> task_o.cb_index == expect_cb_q);
  a_task_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_valid_o && !task_ready_i |=> task_valid_o && $stable(
      task_o
  ));

  // every fetched job is completed once
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_grant_i |-> !alloc_valid_i);
  a_jobs_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_pos_i - done_pos_i == 16'($countones(
      job_valid_i
  )));
  a_cb_done_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_done_valid_i |-> $onehot(
      cb_done_hit_i
  ));

  // fence and engine limits
  a_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && start_fence_i |-> disp_pos_i == done_pos_i);
  a_two_decodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_inflight_i <= 3'd2);

  // one encode of the ring in the encoder
  logic enc_open_q;
  logic [RING_IDX_W-1:0] enc_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_open_q <= 1'b0;
      enc_slot_q <= '0;
    end else if (enc_job_valid_o && enc_job_ready_i) begin
      enc_open_q <= 1'b1;
      enc_slot_q <= enc_job_o.slot;
    end else if (enc_done_valid_i) begin
      enc_open_q <= 1'b0;
    end
  end

  a_enc_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_job_valid_o && !enc_job_ready_i |=> enc_job_valid_o && $stable(
      enc_job_o
  ));
  a_one_encode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_job_valid_o |-> !enc_open_q);
  a_enc_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_done_valid_i |-> enc_open_q && enc_done_i.slot == enc_slot_q);
  a_enc_abort_in_encoder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_abort_o |-> enc_open_q || enc_job_valid_o);

  logic unused_task;
  assign unused_task = ^{task_o, enc_done_i};
endmodule

bind dlp_jobq_ring dlp_jobq_chk u_jobq_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .regs_ring_size_i (regs_ring_size_i),
    .regs_ring_clear_i(regs_ring_clear_i),
    .rec_grant_i      (rec_grant_i),
    .rec_resp_valid_i (rec_resp_valid_i),
    .ring_done_adv_o  (ring_done_adv_o),
    .ring_done_idx_o  (ring_done_idx_o),
    .done_valid_i     (done_job.valid),
    .done_rec_issued_i(done_job.rec_issued),
    .done_started_i   (done_job.started),
    .done_encode_i    (done_job.encode),
    .done_ended_i     (done_job.ended),
    .done_idle_i      (wr_idle_i[done_job.dec_seq]),
    .done_drained_i   (done_job.finished == done_job.issued),
    .done_slot_i      (done_job.slot),
    .task_valid_o     (task_valid_o),
    .task_ready_i     (task_ready_i),
    .task_o           (task_o),
    .fetch_grant_i    (fetch_grant_i),
    .alloc_valid_i    (job_q[alloc_idx].valid),
    .job_valid_i      ({job_q[3].valid, job_q[2].valid, job_q[1].valid, job_q[0].valid}),
    .cb_done_hit_i    (cb_done_hit),
    .cb_done_valid_i  (cb_done_valid_i),
    .dec_inflight_i   (dec_inflight),
    .start_i          (dec_start || enc_start),
    .start_fence_i    (u_disp.desc_q.fence),
    .fetch_pos_i      (fetch_pos_q),
    .disp_pos_i       (disp_pos_q),
    .done_pos_i       (done_pos_q),
    .enc_job_valid_o  (enc_job_valid_o),
    .enc_job_ready_i  (enc_job_ready_i),
    .enc_job_o        (enc_job_o),
    .enc_abort_o      (enc_abort_o),
    .enc_done_valid_i (enc_done_valid_i),
    .enc_done_i       (enc_done_i)
);
