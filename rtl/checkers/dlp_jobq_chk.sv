module dlp_jobq_chk
  import dlp_pkg::*;
#(
    parameter  int unsigned JOBS         = 8,
    parameter  int unsigned FETCH_BURSTS = 2,
    parameter  int unsigned CHECK_DELAY  = 29,
    localparam int unsigned JOB_W        = $clog2(JOBS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [RING_IDX_W-1:0] regs_ring_size_i,
    input logic                          regs_ring_clear_i,
    input logic                          rec_grant_i,
    input logic                          rec_claim_o,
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
    input logic                 fetch_grant_i,
    input logic [          3:0] fetch_count_i,
    input logic [         15:0] fetch_free_i,
    input logic [         15:0] fetch_unfetched_i,
    input logic [          2:0] fetch_block_slot_i,
    input logic [          1:0] fetch_bursts_i,
    input logic                 desc_last_i,
    input logic [     JOBS-1:0] alloc_hit_i,
    input logic                 desc_arrive_i,
    input logic [    JOB_W-1:0] arrive_job_i,
    input logic                 verdict_valid_i,
    input logic [    JOB_W-1:0] verdict_job_i,
    input logic [     JOBS-1:0] alloc_valid_i,
    input logic [     JOBS-1:0] job_valid_i,
    input logic [     JOBS-1:0] cb_done_hit_i,
    input logic                 cb_done_valid_i,
    input logic [    JOB_W-1:0] disp_job_i,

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
    input dlp_enc_done_t enc_done_i,

    // ports the formal proofs look at
    input logic           [AXI_ADDR_W-1:0] regs_ring_base_i,
    input logic                            regs_abort_valid_i,
    input logic           [     TAG_W-1:0] regs_abort_tag_i,
    input logic           [RING_IDX_W-1:0] ring_fetch_idx_o,
    input logic           [AXI_ADDR_W-1:0] fetch_addr_o,
    input logic                            desc_valid_i,
    input logic                            desc_err_i,
    input dlp_desc_t                       desc_i,
    input logic                            rec_req_o,
    input dlp_job_rec_t                    rec_o,
    input logic           [AXI_ADDR_W-1:0] rec_addr_o,
    input logic                            log_abort_valid_o,
    input dlp_err_entry_t                  log_abort_o,

    // aborts not yet resolved
    input logic                         abort_in_valid_i,
    input logic [TAG_W-1:0]             abort_in_tag_i,
    input logic [      3:0][TAG_W+16:0] abort_table_i,
    input logic [     JOBS-1:0]         job_claimed_i,
    input logic [ JOBS-1:0][ TAG_W-1:0] job_tag_i,

    // abort window
    input logic [15:0] proc_pos_i,
    input logic [15:0] abort_in_pos_i,
    input logic [JOBS-1:0] abort_job_hit_i,
    input logic [ 3:0] abort_arrive_hit_i,
    input logic [ 3:0] abort_remove_i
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
  a_task_offer_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      task_valid_o
  ) |-> $past(
      task_ready_i
  ));

  // every fetched job is completed once
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_hit_i & alloc_valid_i) == '0);
  a_alloc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_grant_i |-> $countones(alloc_hit_i) == int'(fetch_count_i));
  a_jobs_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_pos_i - done_pos_i == 16'($countones(
      job_valid_i
  )));

  // the verdict of the field check comes a fixed delay after its arrival
  logic [CHECK_DELAY-1:0] arrive_line_q;
  logic [CHECK_DELAY-1:0][JOB_W-1:0] arrive_job_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_line_q <= '0;
      arrive_job_line_q <= '0;
    end else begin
      arrive_line_q <= {arrive_line_q[CHECK_DELAY-2:0], desc_arrive_i};
      arrive_job_line_q <= {arrive_job_line_q[CHECK_DELAY-2:0], arrive_job_i};
    end
  end

  a_check_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      verdict_valid_i == arrive_line_q[CHECK_DELAY-1]
      && (!verdict_valid_i || verdict_job_i == arrive_job_line_q[CHECK_DELAY-1]));

  // fetch bursts of one to eight slots within the ring, a 512-byte block and the free entries
  a_fetch_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_grant_i |-> fetch_count_i != '0 && fetch_count_i <= 4'd8
      && 16'(fetch_count_i) <= fetch_free_i && 16'(fetch_count_i) <= fetch_unfetched_i
      && 4'(fetch_block_slot_i) + fetch_count_i <= 4'd8
      && 12'(ring_fetch_idx_o) + 12'(fetch_count_i) <= 12'(regs_ring_size_i));
  a_fetch_bursts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_bursts_i <= 2'(FETCH_BURSTS)
      && (!fetch_grant_i || fetch_bursts_i < 2'(FETCH_BURSTS)));
  a_fetch_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && desc_last_i |-> fetch_bursts_i != '0);
  a_cb_done_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_done_valid_i |-> $onehot(
      cb_done_hit_i
  ));

  // fence
  a_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && start_fence_i |-> disp_pos_i == done_pos_i);

  // a task carries the table entry of its job
  a_task_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_valid_o |-> task_o.job == JOB_IDX_W'(disp_job_i));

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

  // twins of the proofs in formal/dlp_jobq_ring_fv.sv, over the jobs in fetch order
  localparam int unsigned FV_JOBS = JOBS;
  localparam int unsigned FV_JOB_W = $clog2(FV_JOBS);
  localparam int unsigned FV_SLOT_BYTES_W = 6;
  localparam int unsigned FV_CREDIT_W = 5;

  typedef struct packed {
    logic [RING_IDX_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic fence;
    logic fetch_err;
  } fv_job_t;

  fv_job_t [FV_JOBS-1:0] fv_job_q;
  logic [15:0] fv_fetch_cnt_q;
  logic [15:0] fv_arrive_cnt_q;
  logic [15:0] fv_done_cnt_q;
  logic [RING_IDX_W-1:0] fv_fetch_idx_q;
  fv_job_t fv_oldest;

  assign fv_oldest = fv_job_q[fv_done_cnt_q[FV_JOB_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_job_q <= '0;
      fv_fetch_cnt_q <= '0;
      fv_arrive_cnt_q <= '0;
      fv_done_cnt_q <= '0;
      fv_fetch_idx_q <= '0;
    end else begin
      if (fetch_grant_i) begin
        for (int beat = 0; beat < 8; beat++) begin
          if (beat < int'(fetch_count_i)) begin
            fv_job_q[FV_JOB_W'(fv_fetch_cnt_q+16'(beat))] <= '{
                slot: fv_fetch_idx_q + RING_IDX_W'(beat),
                default: '0
            };
          end
        end
        fv_fetch_cnt_q <= fv_fetch_cnt_q + 16'(fetch_count_i);
        fv_fetch_idx_q <= (fv_fetch_idx_q + RING_IDX_W'(fetch_count_i) == regs_ring_size_i) ? '0
            : fv_fetch_idx_q + RING_IDX_W'(fetch_count_i);
      end else if (regs_ring_clear_i) begin
        fv_fetch_idx_q <= '0;
      end
      if (desc_valid_i) begin
        fv_job_q[fv_arrive_cnt_q[FV_JOB_W-1:0]].tag <= desc_err_i ? '0 : desc_i.tag;
        fv_job_q[fv_arrive_cnt_q[FV_JOB_W-1:0]].fence <= !desc_err_i && desc_i.fence;
        fv_job_q[fv_arrive_cnt_q[FV_JOB_W-1:0]].fetch_err <= desc_err_i;
        fv_arrive_cnt_q <= fv_arrive_cnt_q + 16'd1;
      end
      if (ring_done_adv_o) begin
        fv_done_cnt_q <= fv_done_cnt_q + 16'd1;
      end
    end
  end

  a_fv_jobs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_grant_i |-> fv_fetch_cnt_q - fv_done_cnt_q + 16'(fetch_count_i) <= 16'(FV_JOBS));

  // jobq_order, fetches and records in slot order
  a_order_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_grant_i |-> fetch_addr_o == regs_ring_base_i
      + (AXI_ADDR_W'(fv_fetch_idx_q) << FV_SLOT_BYTES_W));
  a_order_fetch_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_fetch_idx_o == fv_fetch_idx_q);
  a_order_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_grant_i |-> rec_addr_o == regs_ring_base_i + (AXI_ADDR_W'(expect_idx_q) << FV_SLOT_BYTES_W)
      && fv_oldest.slot == expect_idx_q && rec_o.tag == fv_oldest.tag);

  // jobq_once, one record at a time for an arrived job
  a_once_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_req_o |-> fv_arrive_cnt_q != fv_done_cnt_q && !record_open_q);

  // jobq_abort, one claim or one drop per abort
  logic [(1<<TAG_W)-1:0][FV_CREDIT_W-1:0] fv_abort_credit_q;
  logic fv_rec_aborted;
  logic [1:0] fv_rec_spend;
  logic [1:0] fv_drop_spend;

  // a claim after the grant marks the record before its AW and is spent then
  assign fv_rec_aborted = (rec_grant_i && rec_o.aborted) || rec_claim_o;
  assign fv_rec_spend = 2'(fv_rec_aborted) + 2'(log_abort_valid_o && log_abort_o.tag == rec_o.tag);
  assign fv_drop_spend = 2'(log_abort_valid_o) + 2'(fv_rec_aborted && log_abort_o.tag == rec_o.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_abort_credit_q <= '0;
    end else begin
      for (int tag = 0; tag < (1 << TAG_W); tag++) begin
        fv_abort_credit_q[tag] <= fv_abort_credit_q[tag]
            - FV_CREDIT_W'(fv_rec_aborted && rec_o.tag == TAG_W'(tag))
            - FV_CREDIT_W'(log_abort_valid_o && log_abort_o.tag == TAG_W'(tag))
            + FV_CREDIT_W'(regs_abort_valid_i && regs_abort_tag_i == TAG_W'(tag)
            && fv_abort_credit_q[tag] != '1);
      end
    end
  end

  a_abort_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fv_rec_aborted || log_abort_valid_o |->
      (!fv_rec_aborted || FV_CREDIT_W'(fv_rec_spend) <= fv_abort_credit_q[rec_o.tag])
      && (!log_abort_valid_o
      || FV_CREDIT_W'(fv_drop_spend) <= fv_abort_credit_q[log_abort_o.tag]));

  // a claimed decode takes no task after the cycle of its claim
  logic [JOBS-1:0] fv_claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_claimed_q <= '0;
    end else begin
      fv_claimed_q <= job_claimed_i;
    end
  end

  a_abort_no_task :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_valid_o && task_ready_i |-> !fv_claimed_q[JOB_W'(task_o.job)]);

  // jobq_abort_resolved, every abort is pending, claimed for a record to come, or spent
  localparam int unsigned FV_POS_W = 16;

  logic [(1<<TAG_W)-1:0][FV_CREDIT_W-1:0] fv_abort_held;
  logic [FV_JOBS-1:0] fv_job_held;

  // a table entry of dlp_jobq_abort is its valid bit, tag and position, in that order
  always_comb begin
    fv_abort_held = '0;
    fv_abort_held[abort_in_tag_i] = FV_CREDIT_W'(abort_in_valid_i);
    for (int entry = 0; entry < 4; entry++) begin
      fv_abort_held[abort_table_i[entry][FV_POS_W+:TAG_W]] =
          fv_abort_held[abort_table_i[entry][FV_POS_W+:TAG_W]]
          + FV_CREDIT_W'(abort_table_i[entry][FV_POS_W+TAG_W]);
    end

    // only the oldest job can have its record issued
    for (int idx = 0; idx < FV_JOBS; idx++) begin
      fv_job_held[idx] = job_valid_i[idx] && job_claimed_i[idx]
          && !(done_rec_issued_i && done_pos_i[FV_JOB_W-1:0] == FV_JOB_W'(idx));
      fv_abort_held[job_tag_i[idx]] = fv_abort_held[job_tag_i[idx]]
          + FV_CREDIT_W'(fv_job_held[idx]);
    end
  end

  a_abort_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fv_abort_credit_q == fv_abort_held);

  // jobq_abort_window, claims below P and drops within four cycles of reaching it
  localparam int unsigned FV_DROP_DELAY = 4;

  function automatic logic fv_below(input logic [FV_POS_W-1:0] pos,
                                    input logic [FV_POS_W-1:0] limit);
    logic [FV_POS_W-1:0] distance;
    distance = pos - limit;
    return distance[FV_POS_W-1];
  endfunction

  logic [3:0] fv_window_valid;
  logic [3:0] fv_window_due;
  logic [3:0][2:0] fv_window_age_q;
  logic [3:0][2:0] fv_window_age_next;

  always_comb begin
    int unsigned fill;
    fv_window_age_next = '0;
    fill = 0;
    for (int entry = 0; entry < 4; entry++) begin
      fv_window_valid[entry] = abort_table_i[entry][FV_POS_W+TAG_W];
      fv_window_due[entry] = fv_window_valid[entry]
          && !fv_below(proc_pos_i, abort_table_i[entry][FV_POS_W-1:0]);
      if (fv_window_valid[entry] && !abort_remove_i[entry]) begin
        fv_window_age_next[fill[1:0]] = fv_window_due[entry] ? fv_window_age_q[entry] + 3'd1 : '0;
        fill++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_window_age_q <= '0;
    end else begin
      fv_window_age_q <= fv_window_age_next;
    end
  end

  for (genvar idx = 0; idx < FV_JOBS; idx++) begin : gen_window_take
    a_abort_window_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        abort_job_hit_i[idx] |-> fv_below(done_pos_i + 16'(FV_JOB_W'(FV_JOB_W'(idx)
        - done_pos_i[FV_JOB_W-1:0])), abort_in_pos_i));
  end

  for (genvar entry = 0; entry < 4; entry++) begin : gen_window_entry
    a_abort_window_arrive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        abort_arrive_hit_i[entry] |-> fv_window_valid[entry] && desc_valid_i && !desc_err_i
        && abort_table_i[entry][FV_POS_W+:TAG_W] == desc_i.tag
        && fv_below(proc_pos_i, abort_table_i[entry][FV_POS_W-1:0]));
    a_abort_window_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fv_window_due[entry] |-> fv_window_age_q[entry] < 3'(FV_DROP_DELAY));
  end

  // jobq_dispatch, starts in ring order over both engines
  logic fv_started_q;
  logic [15:0] fv_start_pos_q;
  logic fv_start_encode_q;
  logic [RING_IDX_W-1:0] fv_start_slot_q;
  logic fv_dec_offer;
  logic fv_offer;
  logic [RING_IDX_W-1:0] fv_offer_slot;
  logic fv_offer_found;
  logic [15:0] fv_offer_pos;
  fv_job_t fv_offer_job;

  assign fv_dec_offer = task_valid_o && task_o.first_cb;
  assign fv_offer = fv_dec_offer || enc_job_valid_o;
  assign fv_offer_slot = enc_job_valid_o ? enc_job_o.slot : task_o.slot;

  always_comb begin
    fv_offer_found = 1'b0;
    fv_offer_pos   = fv_done_cnt_q;
    fv_offer_job   = '0;
    for (int age = 0; age < FV_JOBS; age++) begin
      if (!fv_offer_found && 16'(age) < fv_fetch_cnt_q - fv_done_cnt_q
          && fv_job_q[FV_JOB_W'(fv_done_cnt_q + 16'(age))].slot == fv_offer_slot) begin
        fv_offer_found = 1'b1;
        fv_offer_pos   = fv_done_cnt_q + 16'(age);
        fv_offer_job   = fv_job_q[FV_JOB_W'(fv_done_cnt_q+16'(age))];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fv_started_q <= 1'b0;
      fv_start_pos_q <= '0;
      fv_start_encode_q <= 1'b0;
      fv_start_slot_q <= '0;
    end else if ((fv_dec_offer && task_ready_i) || (enc_job_valid_o && enc_job_ready_i)) begin
      fv_started_q <= 1'b1;
      fv_start_pos_q <= fv_offer_pos;
      fv_start_encode_q <= enc_job_valid_o;
      fv_start_slot_q <= fv_offer_slot;
    end else if (ring_done_adv_o && fv_start_pos_q == fv_done_cnt_q) begin
      fv_started_q <= 1'b0;
    end
  end

  a_dispatch_one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(task_valid_o && enc_job_valid_o));
  a_dispatch_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fv_offer |-> fv_offer_found && fv_offer_pos - fv_done_cnt_q < fv_arrive_cnt_q - fv_done_cnt_q
      && !fv_offer_job.fetch_err);
  a_dispatch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fv_offer && fv_started_q |-> fv_offer_pos - fv_done_cnt_q > fv_start_pos_q - fv_done_cnt_q);
  a_dispatch_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fv_offer && fv_offer_job.fence |-> fv_offer_pos == fv_done_cnt_q);
  a_dispatch_tasks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_valid_o && !task_o.first_cb |-> fv_started_q && !fv_start_encode_q
      && task_o.slot == fv_start_slot_q);

  logic unused_task;
  assign unused_task = ^{task_o, enc_done_i, desc_i, rec_o, log_abort_o, fv_oldest, fv_offer_job};
endmodule

bind dlp_jobq_ring dlp_jobq_chk #(
    .JOBS        (JOBS),
    .FETCH_BURSTS(FETCH_BURSTS),
    .CHECK_DELAY (CHECK_DELAY)
) u_jobq_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .regs_ring_size_i  (regs_ring_size_i),
    .regs_ring_clear_i (regs_ring_clear_i),
    .rec_grant_i       (rec_grant_i),
    .rec_claim_o       (rec_claim_o),
    .rec_resp_valid_i  (rec_resp_valid_i),
    .ring_done_adv_o   (ring_done_adv_o),
    .ring_done_idx_o   (ring_done_idx_o),
    .done_valid_i      (done_job.valid),
    .done_rec_issued_i (done_job.rec_issued),
    .done_started_i    (done_job.started),
    .done_encode_i     (done_job.encode),
    .done_ended_i      (done_job.ended),
    .done_idle_i       (wr_idle_i[done_idx]),
    .done_drained_i    (done_job.finished == done_job.issued),
    .done_slot_i       (done_job.slot),
    .task_valid_o      (task_valid_o),
    .task_ready_i      (task_ready_i),
    .task_o            (task_o),
    .fetch_grant_i     (fetch_grant_i),
    .fetch_count_i     (fetch_count),
    .fetch_free_i      (fetch_free),
    .fetch_unfetched_i (fetch_unfetched),
    .fetch_block_slot_i(fetch_block_slot),
    .fetch_bursts_i    (2'(bursts_q)),
    .desc_last_i       (desc_last_i),
    .alloc_hit_i       (alloc_hit),
    .desc_arrive_i     (desc_arrive),
    .arrive_job_i      (proc_idx),
    .verdict_valid_i   (verdict_valid),
    .verdict_job_i     (verdict_idx),
    .alloc_valid_i     (job_valid),
    .job_valid_i       (job_valid),
    .cb_done_hit_i     (cb_done_hit),
    .cb_done_valid_i   (cb_done_valid_i),
    .disp_job_i        (disp_idx),
    .start_i           (dec_start || enc_start),
    .start_fence_i     (u_disp.desc_q.fence),
    .fetch_pos_i       (fetch_pos_q),
    .disp_pos_i        (disp_pos_q),
    .done_pos_i        (done_pos_q),
    .enc_job_valid_o   (enc_job_valid_o),
    .enc_job_ready_i   (enc_job_ready_i),
    .enc_job_o         (enc_job_o),
    .enc_abort_o       (enc_abort_o),
    .enc_done_valid_i  (enc_done_valid_i),
    .enc_done_i        (enc_done_i),
    .regs_ring_base_i  (regs_ring_base_i),
    .regs_abort_valid_i(regs_abort_valid_i),
    .regs_abort_tag_i  (regs_abort_tag_i),
    .ring_fetch_idx_o  (ring_fetch_idx_o),
    .fetch_addr_o      (fetch_addr_o),
    .desc_valid_i      (desc_valid_i),
    .desc_err_i        (desc_err_i),
    .desc_i            (desc_i),
    .rec_req_o         (rec_req_o),
    .rec_o             (rec_o),
    .rec_addr_o        (rec_addr_o),
    .log_abort_valid_o (log_abort_valid_o),
    .log_abort_o       (log_abort_o),
    .abort_in_valid_i  (u_abort.abort_in_valid_q),
    .abort_in_tag_i    (u_abort.abort_in_tag_q),
    .abort_table_i     (u_abort.abort_q),
    .job_claimed_i     (job_claimed),
    .job_tag_i         (job_tag),
    .proc_pos_i        (proc_pos_q),
    .abort_in_pos_i    (u_abort.abort_in_pos_q),
    .abort_job_hit_i   (abort_job_hit),
    .abort_arrive_hit_i(u_abort.arrive_hit),
    .abort_remove_i    (u_abort.abort_remove)
);
