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
    input logic                          done_idle_i,
    input logic                          done_drained_i,
    input logic         [RING_IDX_W-1:0] done_slot_i,
    input logic                          task_valid_o,
    input logic                          task_ready_i,
    input dlp_cb_task_t                  task_o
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
  a_record_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_grant_i |-> done_idle_i && done_drained_i);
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
    .done_valid_i     (job_q[done_seq_q].valid),
    .done_rec_issued_i(job_q[done_seq_q].rec_issued),
    .done_idle_i      (wr_idle_i[done_seq_q]),
    .done_drained_i   (job_q[done_seq_q].finished == job_q[done_seq_q].issued),
    .done_slot_i      (job_q[done_seq_q].slot),
    .task_valid_o     (task_valid_o),
    .task_ready_i     (task_ready_i),
    .task_o           (task_o)
);
