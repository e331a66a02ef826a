module dlp_jobq_ring_fv
  import dlp_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic               db_valid_i,
    input logic         [2:0] db_count_i,
    input logic               abort_valid_i,
    input logic               abort_tag_i,
    input logic               fetch_grant_i,
    input logic               desc_valid_i,
    input logic               desc_err_i,
    input logic               desc_encode_i,
    input logic               desc_tag_i,
    input logic               desc_two_cb_i,
    input logic               desc_fence_i,
    input logic               task_ready_i,
    input logic               cb_done_valid_i,
    input dlp_cb_done_t       cb_done_i,
    input logic         [7:0] wr_idle_i,
    input logic               rd_err_i,
    input logic         [2:0] rd_err_slot_i,
    input logic               wr_err_i,
    input logic               wr_err_enc_i,
    input logic         [4:0] wr_err_job_i,
    input logic               rec_grant_i,
    input logic               rec_issue_i,
    input logic               rec_pending_i,
    input logic               rec_resp_valid_i,
    input logic               rec_resp_err_i,
    input logic               enc_job_ready_i,
    input logic               enc_done_valid_i,
    input logic         [1:0] enc_done_err_i,
    input logic               hi_clock_run_i
);

`ifdef FV_JOBQ_DEEP
  localparam int unsigned RING_SIZE = 8;
`else
  localparam int unsigned RING_SIZE = 4;
`endif
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 32'h0000_4000;
  localparam int unsigned SLOT_BYTES_W = 6;
  localparam int unsigned SLOT_W = $clog2(RING_SIZE);
  localparam int unsigned CNT_W = SLOT_W + 2;
  localparam int unsigned BEAT_W = SLOT_W + 1;
  localparam int unsigned TASKS_MAX = 2 * RING_SIZE;
  localparam int unsigned TASK_CNT_W = $clog2(TASKS_MAX + 1);
  localparam int unsigned BURSTS = 2;

  // environment response bounds, in cycles, for the progress check
  localparam int unsigned FETCH_WAIT = 2;
  localparam int unsigned DESC_WAIT = 2;
  localparam int unsigned TASK_WAIT = 2;
  localparam int unsigned CB_WAIT = 3;
  localparam int unsigned IDLE_WAIT = 2;
  localparam int unsigned REC_WAIT = 2;
  localparam int unsigned RESP_WAIT = 2;
  localparam int unsigned ENC_WAIT = 2;
  localparam int unsigned ENC_DONE_WAIT = 3;

  // The slowest case is a two-block decode whose descriptor is still out when it becomes the
  // oldest, with every response at its bound. It takes 3 cycles to the descriptor, 7 to the
  // first task, 4 to the second and 4 more to its completion, then 3 to drain, 2 to the record
  // request and 7 to the write response.
  localparam int unsigned PROGRESS_BOUND = 30;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // reset in the first cycle only
  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  assign rst_ni = !reset_q;

  // device under test
  dlp_desc_t desc;
  dlp_enc_done_t enc_done;
  logic [RING_IDX_W-1:0] fetch_idx;
  logic [RING_IDX_W-1:0] done_idx;
  logic done_adv;
  logic fetch_req;
  logic [AXI_ADDR_W-1:0] fetch_addr;
  logic [BEAT_LEN_W-1:0] fetch_len;
  logic desc_last;
  logic task_valid;
  dlp_cb_task_t task_data;
  logic enc_job_valid;
  dlp_enc_job_t enc_job;
  logic rec_req;
  logic rec_claim;
  dlp_job_rec_t rec;
  logic [AXI_ADDR_W-1:0] rec_addr;
  logic log_abort_valid;
  dlp_err_entry_t log_abort;
  slot_t enc_slot_q;

  always_comb begin
    desc = '0;
    desc.opcode = desc_encode_i ? OP_ENCODE : OP_DECODE;
    desc.tag = TAG_W'(desc_tag_i);
    desc.c = desc_two_cb_i ? CB_W'(2) : CB_W'(1);
    desc.fence = desc_fence_i;
    enc_done = '0;
    enc_done.slot = RING_IDX_W'(enc_slot_q);
    enc_done.read_error = enc_done_err_i[0];
    enc_done.write_error = enc_done_err_i[1];
  end

  dlp_jobq_ring #(
      .RING_HI     (1'b0),
      .JOBS        (RING_SIZE),
      .FETCH_BURSTS(BURSTS)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_ring_base_i  (RING_BASE),
      .regs_ring_size_i  (RING_IDX_W'(RING_SIZE)),
      .regs_ring_clear_i (1'b0),
      .regs_db_valid_i   (db_valid_i),
      .regs_db_count_i   (RING_IDX_W'(db_count_i)),
      .regs_abort_valid_i(abort_valid_i),
      .regs_abort_tag_i  (TAG_W'(abort_tag_i)),
      .regs_oms_offset_i ({OMS_OFFSET_RESET, OMS_OFFSET_RESET}),
      .regs_mem_latency_i(MEM_LATENCY_RESET),
      .ring_fetch_idx_o  (fetch_idx),
      .ring_done_idx_o   (done_idx),
      .ring_done_adv_o   (done_adv),
      .ring_running_o    (),
      .hi_clock_run_i    (hi_clock_run_i),
      .clock_run_o       (),
      .fetch_req_o       (fetch_req),
      .fetch_addr_o      (fetch_addr),
      .fetch_len_o       (fetch_len),
      .fetch_grant_i     (fetch_grant_i),
      .desc_valid_i      (desc_valid_i),
      .desc_i            (desc),
      .desc_err_i        (desc_err_i),
      .desc_last_i       (desc_last),
      .task_valid_o      (task_valid),
      .task_ready_i      (task_ready_i),
      .task_o            (task_data),
      .cb_done_valid_i   (cb_done_valid_i),
      .cb_done_i         (cb_done_i),
      .enc_job_valid_o   (enc_job_valid),
      .enc_job_ready_i   (enc_job_ready_i),
      .enc_job_o         (enc_job),
      .enc_abort_o       (),
      .enc_done_valid_i  (enc_done_valid_i),
      .enc_done_i        (enc_done),
      .enc_busy_o        (),
      .wr_idle_i         (wr_idle_i[RING_SIZE-1:0]),
      .rd_err_i          (rd_err_i),
      .rd_err_slot_i     (RING_IDX_W'(rd_err_slot_i)),
      .wr_err_i          (wr_err_i),
      .wr_err_enc_i      (wr_err_enc_i),
      .wr_err_job_i      (wr_err_job_i),
      .rd_err_tag_o      (),
      .wr_err_tag_o      (),
      .rec_req_o         (rec_req),
      .rec_o             (rec),
      .rec_addr_o        (rec_addr),
      .rec_grant_i       (rec_grant_i),
      .rec_issue_i       (rec_issue_i),
      .rec_pending_i     (rec_pending_i),
      .rec_claim_o       (rec_claim),
      .rec_resp_valid_i  (rec_resp_valid_i),
      .rec_resp_err_i    (rec_resp_err_i),
      .log_fetch_valid_o (),
      .log_fetch_o       (),
      .log_desc_valid_o  (),
      .log_desc_o        (),
      .log_abort_valid_o (log_abort_valid),
      .log_abort_o       (log_abort),
      .log_rec_valid_o   (),
      .log_rec_o         (),
      .log_late_valid_o  (),
      .log_late_o        ()
  );

  // ring bookkeeping, counted without wrap
  cnt_t prod_cnt_q;
  cnt_t fetch_cnt_q;
  cnt_t done_cnt_q;
  slot_t fetch_slot_q;
  slot_t done_slot_q;
  cnt_t arrive_cnt_q;
  logic [BURSTS-1:0][BEAT_W-1:0] burst_left_q;
  logic [1:0] burst_cnt_q;
  logic burst_open_q;
  cnt_t fetch_count;
  slot_t arrive_slot;
  logic rec_open_q;
  logic [RING_SIZE-1:0] info_arrived_q;
  logic [RING_SIZE-1:0] info_fetch_err_q;
  logic [RING_SIZE-1:0] info_tag_q;
  logic [RING_SIZE-1:0] info_fence_q;
  cnt_t [RING_SIZE-1:0] info_pos_q;
  logic [RING_SIZE-1:0] info_encode_q;
  logic [RING_SIZE-1:0] info_two_cb_q;
  logic fetch_fire;
  logic rec_fire;
  logic enc_fire;
  logic task_fire;
  cnt_t pending;

  assign fetch_fire = fetch_grant_i;
  assign rec_fire = rec_grant_i;
  assign enc_fire = enc_job_valid && enc_job_ready_i;
  assign task_fire = task_valid && task_ready_i;
  assign pending = prod_cnt_q - done_cnt_q;
  assign fetch_count = cnt_t'(fetch_len) + cnt_t'(1);
  assign arrive_slot = slot_t'(arrive_cnt_q);

  // the slots of the ring map one to one onto its table, and a burst ends at the last beat
  // of the oldest outstanding one
  assign desc_last = burst_left_q[0] == BEAT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_cnt_q <= '0;
      fetch_cnt_q <= '0;
      done_cnt_q <= '0;
      fetch_slot_q <= '0;
      done_slot_q <= '0;
      arrive_cnt_q <= '0;
      burst_left_q <= '0;
      burst_cnt_q <= '0;
      burst_open_q <= 1'b0;
      rec_open_q <= 1'b0;
      info_arrived_q <= '0;
      info_fetch_err_q <= '0;
      info_tag_q <= '0;
      info_fence_q <= '0;
      info_pos_q <= '0;
      info_encode_q <= '0;
      info_two_cb_q <= '0;
    end else begin
      if (db_valid_i) begin
        prod_cnt_q <= prod_cnt_q + cnt_t'(db_count_i);
      end
      if (fetch_fire) begin
        fetch_cnt_q  <= fetch_cnt_q + fetch_count;
        fetch_slot_q <= fetch_slot_q + slot_t'(fetch_count);
        for (int beat = 0; beat < RING_SIZE; beat++) begin
          if (cnt_t'(beat) < fetch_count) begin
            info_arrived_q[fetch_slot_q+slot_t'(beat)] <= 1'b0;
            info_pos_q[fetch_slot_q+slot_t'(beat)] <= fetch_cnt_q + cnt_t'(beat);
          end
        end
      end
      if (desc_valid_i) begin
        arrive_cnt_q <= arrive_cnt_q + cnt_t'(1);
        burst_open_q <= !desc_last;
        info_arrived_q[arrive_slot] <= 1'b1;
        info_fetch_err_q[arrive_slot] <= desc_err_i;
        info_tag_q[arrive_slot] <= desc_err_i ? 1'b0 : desc_tag_i;
        info_fence_q[arrive_slot] <= desc_fence_i;
        info_encode_q[arrive_slot] <= desc_encode_i;
        info_two_cb_q[arrive_slot] <= desc_two_cb_i;
      end

      // outstanding bursts, oldest first
      begin
        logic [BURSTS-1:0][BEAT_W-1:0] left;
        logic [1:0] count;
        left  = burst_left_q;
        count = burst_cnt_q;
        if (desc_valid_i) begin
          if (desc_last) begin
            left  = {BEAT_W'(0), left[1]};
            count = count - 2'd1;
          end else begin
            left[0] = left[0] - BEAT_W'(1);
          end
        end
        if (fetch_fire) begin
          left[count[0]] = BEAT_W'(fetch_count);
          count = count + 2'd1;
        end
        burst_left_q <= left;
        burst_cnt_q  <= count;
      end
      if (rec_fire) begin
        rec_open_q <= 1'b1;
      end else if (rec_resp_valid_i) begin
        rec_open_q <= 1'b0;
      end
      if (done_adv) begin
        done_cnt_q  <= done_cnt_q + cnt_t'(1);
        done_slot_q <= done_slot_q + slot_t'(1);
      end
    end
  end

  // software keeps the ring within its size, the register block spaces its writes
  logic abort_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
    end else begin
      abort_valid_q <= abort_valid_i;
    end
  end

  m_doorbell_room :
  assume property (@(posedge clk_i)
      !db_valid_i || (db_count_i != '0 && cnt_t'(db_count_i) <= cnt_t'(RING_SIZE) - pending));
  m_abort_spacing :
  assume property (@(posedge clk_i) !(abort_valid_i && abort_valid_q));

  // the front end keeps its ready until it takes a task
  logic task_ready_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      task_ready_held_q <= 1'b0;
    end else begin
      task_ready_held_q <= task_ready_i && !task_valid;
    end
  end

  m_task_ready_held :
  assume property (@(posedge clk_i) !task_ready_held_q || task_ready_i);

  // the fetch engine serves one request at a time
  m_fetch_grant :
  assume property (@(posedge clk_i) !fetch_grant_i || fetch_req);
  m_desc_expected :
  assume property (@(posedge clk_i) !desc_valid_i || burst_cnt_q != '0);

`ifdef FV_JOBQ_PROGRESS

  // decode tasks complete in issue order
  typedef struct packed {
    logic [JOB_IDX_W-1:0] job;
    logic last_cb;
  } task_rec_t;

  task_rec_t [TASKS_MAX-1:0] task_fifo_q;
  logic [TASK_CNT_W-1:0] task_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      task_fifo_q  <= '0;
      task_count_q <= '0;
    end else begin
      if (cb_done_valid_i) begin
        task_fifo_q <= {task_rec_t'('0), task_fifo_q[TASKS_MAX-1:1]};
      end
      if (task_fire) begin
        task_fifo_q[task_count_q-(cb_done_valid_i?1 : 0)] <= '{
            job: task_data.job,
            last_cb: task_data.last_cb
        };
      end
      task_count_q <= task_count_q + (task_fire ? 1 : 0) - (cb_done_valid_i ? 1 : 0);
    end
  end

  m_cb_done_expected :
  assume property (@(posedge clk_i)
      !cb_done_valid_i || (task_count_q != '0 && cb_done_i.prio == 1'b0
      && cb_done_i.job == task_fifo_q[0].job && cb_done_i.last_cb == task_fifo_q[0].last_cb));
  a_env_task_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !task_fire || task_count_q < TASKS_MAX || cb_done_valid_i);

`endif

  // the encoder takes one job and reports its end
  logic enc_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_in_q   <= 1'b0;
      enc_slot_q <= '0;
    end else if (enc_fire) begin
      enc_in_q   <= 1'b1;
      enc_slot_q <= slot_t'(enc_job.slot);
    end else if (enc_done_valid_i) begin
      enc_in_q <= 1'b0;
    end
  end

  m_enc_done_expected :
  assume property (@(posedge clk_i) !enc_done_valid_i || enc_in_q);

  // one job record at a time
  m_rec_grant :
  assume property (@(posedge clk_i) !rec_grant_i || (rec_req && !rec_open_q));
  m_rec_resp :
  assume property (@(posedge clk_i) !rec_resp_valid_i || rec_open_q);
  m_rec_pending :
  assume property (@(posedge clk_i) !rec_pending_i || (rec_open_q && !rec_resp_valid_i));

  // dlp_jobq grants the record's AW only while its command waits, which is when it raises
  // rec_pending_i
  m_rec_issue :
  assume property (@(posedge clk_i) !rec_issue_i || rec_pending_i);

`ifdef FV_JOBQ_PROGRESS

  // every response arrives within its bound
  logic [2:0] fetch_wait_q;
  logic [2:0] desc_wait_q;
  logic [2:0] task_wait_q;
  logic [2:0] cb_wait_q;
  logic [RING_SIZE-1:0][2:0] idle_wait_q;
  logic [2:0] rec_wait_q;
  logic [2:0] resp_wait_q;
  logic [2:0] enc_wait_q;
  logic [2:0] enc_done_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_wait_q <= '0;
      desc_wait_q <= '0;
      task_wait_q <= '0;
      cb_wait_q <= '0;
      idle_wait_q <= '0;
      rec_wait_q <= '0;
      resp_wait_q <= '0;
      enc_wait_q <= '0;
      enc_done_wait_q <= '0;
    end else begin
      fetch_wait_q <= fetch_req && !fetch_grant_i ? fetch_wait_q + 3'd1 : '0;
      desc_wait_q <= burst_cnt_q != '0 && !desc_valid_i ? desc_wait_q + 3'd1 : '0;
      task_wait_q <= !task_ready_i ? task_wait_q + 3'd1 : '0;
      cb_wait_q <= task_count_q != '0 && !cb_done_valid_i ? cb_wait_q + 3'd1 : '0;
      for (int job = 0; job < RING_SIZE; job++) begin
        idle_wait_q[job] <= !wr_idle_i[job] ? idle_wait_q[job] + 3'd1 : '0;
      end
      rec_wait_q <= rec_req && !rec_grant_i ? rec_wait_q + 3'd1 : '0;
      resp_wait_q <= rec_open_q && !rec_resp_valid_i ? resp_wait_q + 3'd1 : '0;
      enc_wait_q <= enc_job_valid && !enc_job_ready_i ? enc_wait_q + 3'd1 : '0;
      enc_done_wait_q <= enc_in_q && !enc_done_valid_i ? enc_done_wait_q + 3'd1 : '0;
    end
  end

  m_fetch_wait :
  assume property (@(posedge clk_i) !fetch_req || fetch_grant_i || fetch_wait_q < FETCH_WAIT);
  m_desc_wait :
  assume property (@(posedge clk_i) burst_cnt_q == '0 || desc_valid_i || desc_wait_q < DESC_WAIT);
  m_task_wait :
  assume property (@(posedge clk_i) task_ready_i || task_wait_q < TASK_WAIT);
  m_cb_wait :
  assume property (@(posedge clk_i) task_count_q == '0 || cb_done_valid_i || cb_wait_q < CB_WAIT);
  for (genvar job = 0; job < RING_SIZE; job++) begin : gen_idle_wait
    m_idle_wait :
    assume property (@(posedge clk_i) wr_idle_i[job] || idle_wait_q[job] < IDLE_WAIT);
  end

  // the writes of a job drain once its tasks are done, and stay drained until its next task
  logic [RING_SIZE-1:0] job_tasks;
  logic [RING_SIZE-1:0] idle_hold_q;

  always_comb begin
    job_tasks = '0;
    for (int entry = 0; entry < TASKS_MAX; entry++) begin
      if (entry < int'(task_count_q)) begin
        job_tasks[slot_t'(task_fifo_q[entry].job)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_hold_q <= '1;
    end else begin
      for (int job = 0; job < RING_SIZE; job++) begin
        if (task_fire && task_data.job == JOB_IDX_W'(job)) begin
          idle_hold_q[job] <= 1'b0;
        end else if (!job_tasks[job] && wr_idle_i[job]) begin
          idle_hold_q[job] <= 1'b1;
        end
      end
    end
  end

  m_idle_hold :
  assume property (@(posedge clk_i) (idle_hold_q & ~wr_idle_i) == '0);
  m_rec_wait :
  assume property (@(posedge clk_i) !rec_req || rec_grant_i || rec_wait_q < REC_WAIT);
  m_resp_wait :
  assume property (@(posedge clk_i) !rec_open_q || rec_resp_valid_i || resp_wait_q < RESP_WAIT);
  m_enc_wait :
  assume property (@(posedge clk_i) !enc_job_valid || enc_job_ready_i || enc_wait_q < ENC_WAIT);
  m_enc_done_wait :
  assume property (@(posedge clk_i)
      !enc_in_q || enc_done_valid_i || enc_done_wait_q < ENC_DONE_WAIT);

  // the oldest fetched job completes within the bound of becoming the oldest
  logic [5:0] oldest_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_age_q <= '0;
    end else if (done_adv || fetch_cnt_q == done_cnt_q) begin
      oldest_age_q <= '0;
    end else if (oldest_age_q != '1) begin
      oldest_age_q <= oldest_age_q + 6'd1;
    end
  end

  a_once_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_age_q <= 6'(PROGRESS_BOUND));

  // a fifth completion within the depth, back in slot 0
  c_progress_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_adv && done_cnt_q == cnt_t'(4));


`endif

`ifdef FV_JOBQ_INV

  // induction invariants, tying the ring's positions and job table to the bookkeeping
  cnt_t  in_flight;
  cnt_t  arrived;
  cnt_t  taken;
  slot_t disp_slot;

  assign in_flight = fetch_cnt_q - done_cnt_q;
  assign arrived   = arrive_cnt_q - done_cnt_q;
  assign taken     = cnt_t'(u_ring.take_pos_q - u_ring.done_pos_q);
  assign disp_slot = slot_t'(u_ring.disp_pos_q);

  a_inv_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ring.prod_pos_q - u_ring.done_pos_q == 16'(pending)
      && u_ring.fetch_pos_q - u_ring.done_pos_q == 16'(in_flight)
      && u_ring.proc_pos_q - u_ring.done_pos_q == 16'(arrived)
      && u_ring.take_pos_q - u_ring.done_pos_q <= 16'(arrived)
      && u_ring.done_pos_q[SLOT_W-1:0] == done_slot_q);
  a_inv_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending <= cnt_t'(RING_SIZE) && in_flight <= pending && arrived <= in_flight
      && fetch_slot_q == done_slot_q + slot_t'(in_flight) && arrive_slot == done_slot_q + slot_t'(arrived));
  a_inv_indices :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ring.fetch_idx_q == RING_IDX_W'(fetch_slot_q)
      && u_ring.done_idx_q == RING_IDX_W'(done_slot_q));

  // the outstanding bursts hold exactly the beats fetched and not arrived
  cnt_t burst_beats;

  assign burst_beats = (burst_cnt_q != '0 ? cnt_t'(burst_left_q[0]) : '0)
      + (burst_cnt_q == 2'd2 ? cnt_t'(burst_left_q[1]) : '0);

  a_inv_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ring.bursts_q == burst_cnt_q && burst_cnt_q <= 2'(BURSTS)
      && burst_beats == fetch_cnt_q - arrive_cnt_q
      && (burst_cnt_q == '0 || burst_left_q[0] != '0)
      && (burst_cnt_q != 2'd2 || burst_left_q[1] != '0)
      && (burst_cnt_q == 2'd2 || burst_left_q[1] == '0)
      && (burst_cnt_q != '0 || burst_left_q[0] == '0)
      && u_ring.burst_open_q == burst_open_q && (!burst_open_q || burst_cnt_q != '0));
  a_inv_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_open_q == (in_flight != '0 && u_ring.job_q[done_slot_q].rec_issued));
  // the dispatcher holds the newest job, every older arrived job is closed
  localparam logic [2:0] DS_IDLE = 3'd0;
  localparam logic [2:0] DS_SETUP = 3'd1;
  localparam logic [2:0] DS_WAIT = 3'd2;
  localparam logic [2:0] DS_DISPATCH = 3'd3;
  localparam logic [2:0] DS_OFFER = 3'd4;
  localparam logic [2:0] DS_LOAD = 3'd5;

  logic [2:0] disp_state;
  logic disp_busy;

  assign disp_state = u_ring.u_disp.state_q;
  assign disp_busy  = disp_state != DS_IDLE;

  a_inv_disp_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_state <= DS_LOAD && u_ring.u_disp.enc_valid_q == (disp_state == DS_OFFER)
      && (!u_ring.u_disp.task_valid_q || disp_state == DS_DISPATCH)
      && (!disp_busy || (taken != '0 && u_ring.disp_pos_q == u_ring.take_pos_q - 16'd1)));
  // the stand-in check answers before the searches can end, so the dispatcher never waits on it
  a_inv_disp_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_ring.u_disp.u_setup.busy_q || u_ring.u_disp.setup_start_q) == (disp_state == DS_SETUP)
      && !(u_ring.u_disp.u_setup.busy_q && u_ring.u_disp.setup_start_q)
      && !u_ring.u_disp.searched_q
      && (disp_state != DS_SETUP || u_ring.u_disp.setup_start_q
      || u_ring.job_q[disp_slot].checked));
  a_inv_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_ring.u_check.verdict_valid_o || (arrived != '0
      && u_ring.u_check.verdict_job_o == arrive_slot - slot_t'(1)
      && info_arrived_q[arrive_slot-slot_t'(1)] && !info_fetch_err_q[arrive_slot-slot_t'(1)]));
  a_inv_disp_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !disp_busy || (u_ring.job_q[disp_slot].arrived && !u_ring.job_q[disp_slot].fetch_err
      && !u_ring.job_q[disp_slot].dispatched
      && (disp_state == DS_LOAD
      || (u_ring.job_q[disp_slot].encode == (u_ring.u_disp.desc_q.opcode == OP_ENCODE)
      && u_ring.job_q[disp_slot].c == u_ring.u_disp.desc_q.c
      && info_fence_q[disp_slot] == u_ring.u_disp.desc_q.fence))
      && (disp_state != DS_LOAD || (u_ring.stored_desc.opcode
      == (info_encode_q[disp_slot] ? OP_ENCODE : OP_DECODE)
      && u_ring.stored_desc.c == (info_two_cb_q[disp_slot] ? 8'd2 : 8'd1)
      && u_ring.stored_desc.fence == info_fence_q[disp_slot]))
      && u_ring.u_disp.slot_q == RING_IDX_W'(disp_slot)
      && (disp_state != DS_WAIT || u_ring.u_disp.cb_index_q == '0)
      && u_ring.job_q[disp_slot].started == (disp_state == DS_DISPATCH
      || disp_state == DS_OFFER)));
  a_inv_disp_tasks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_state != DS_DISPATCH || (!u_ring.job_q[disp_slot].encode
      && u_ring.u_disp.task_job_q == JOB_IDX_W'(disp_slot)
      && 9'(u_ring.u_disp.cb_index_q) == u_ring.job_q[disp_slot].issued
      && u_ring.job_q[disp_slot].issued < 9'(u_ring.job_q[disp_slot].c)
      && (!u_ring.u_disp.task_valid_q || (u_ring.u_disp.task_q.slot == RING_IDX_W'(disp_slot)
      && u_ring.u_disp.task_q.job == JOB_IDX_W'(disp_slot)
      && u_ring.u_disp.task_q.cb_index == u_ring.u_disp.cb_index_q
      && u_ring.u_disp.task_q.first_cb == (u_ring.u_disp.cb_index_q == '0)
      && u_ring.u_disp.task_q.last_cb
      == (u_ring.u_disp.cb_index_q == u_ring.job_q[disp_slot].c - 8'd1)))));
  a_inv_disp_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_state != DS_OFFER || (u_ring.job_q[disp_slot].encode && !enc_in_q
      && u_ring.enc_busy_q && u_ring.enc_idx_q == disp_slot
      && u_ring.u_disp.enc_job_q.slot == RING_IDX_W'(disp_slot)));
  a_inv_encoder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enc_in_q || (u_ring.enc_busy_q && enc_slot_q == u_ring.enc_idx_q));

  for (genvar idx = 0; idx < RING_SIZE; idx++) begin : gen_inv
    slot_t age;
    logic  in_table;
    logic  oldest;
    logic  untaken;
    logic  known;

    assign age = slot_t'(idx) - done_slot_q;
    assign in_table = cnt_t'(age) < in_flight;
    assign oldest = slot_t'(idx) == done_slot_q;
    assign untaken = cnt_t'(age) >= taken;
    assign known = info_arrived_q[idx] && !info_fetch_err_q[idx];

    a_inv_job_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_ring.job_q[idx].valid == in_table);
    a_inv_job_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || (u_ring.job_q[idx].slot == RING_IDX_W'(idx)
        && info_pos_q[idx] == done_cnt_q + cnt_t'(age)));
    a_inv_job_arrived :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || (u_ring.job_q[idx].arrived == info_arrived_q[idx]
        && info_arrived_q[idx] == (cnt_t'(age) < arrived)));
    a_inv_job_desc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || !known || (u_ring.job_q[idx].encode == info_encode_q[idx]
        && u_ring.job_q[idx].c == (info_two_cb_q[idx] ? 8'd2 : 8'd1)
        && dlp_desc_t'(u_ring.u_desc_ram.mem_q[idx]).opcode == (info_encode_q[idx] ? OP_ENCODE : OP_DECODE)
        && dlp_desc_t'(u_ring.u_desc_ram.mem_q[idx]).c == (info_two_cb_q[idx] ? 8'd2 : 8'd1)
        && dlp_desc_t'(u_ring.u_desc_ram.mem_q[idx]).fence == info_fence_q[idx]));
    a_inv_job_untaken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || !untaken || (!u_ring.job_q[idx].started && !u_ring.job_q[idx].rec_issued
        && u_ring.job_q[idx].dispatched == (info_arrived_q[idx] && info_fetch_err_q[idx])));
    a_inv_job_fetch_err :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || u_ring.job_q[idx].fetch_err == (info_arrived_q[idx] && info_fetch_err_q[idx]));
    a_inv_job_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || u_ring.job_q[idx].tag == TAG_W'(info_arrived_q[idx] && info_tag_q[idx]));
    a_inv_job_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || u_ring.job_q[idx].arrived || (!u_ring.job_q[idx].rec_issued
        && !u_ring.job_q[idx].started && !u_ring.job_q[idx].dispatched
        && !u_ring.job_q[idx].claimed && !u_ring.job_q[idx].encode && !u_ring.job_q[idx].ended
        && !u_ring.job_q[idx].checked
        && u_ring.job_q[idx].issued == '0 && u_ring.job_q[idx].finished == '0));
    a_inv_job_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || ((!u_ring.job_q[idx].dispatched || u_ring.job_q[idx].arrived)
        && (!u_ring.job_q[idx].arrived || u_ring.job_q[idx].dispatched
        || (disp_busy && slot_t'(idx) == disp_slot) || untaken)
        && (!u_ring.job_q[idx].started || (u_ring.job_q[idx].arrived
        && !u_ring.job_q[idx].fetch_err))
        && (!u_ring.job_q[idx].encode || (u_ring.job_q[idx].arrived
        && !u_ring.job_q[idx].fetch_err))
        && (!u_ring.job_q[idx].claimed || (u_ring.job_q[idx].arrived
        && !u_ring.job_q[idx].fetch_err))
        && (u_ring.job_q[idx].checked == (u_ring.job_q[idx].arrived && !u_ring.job_q[idx].fetch_err
        && !(u_ring.u_check.verdict_valid_o && u_ring.u_check.verdict_job_o == slot_t'(idx))))
        && (u_ring.job_q[idx].issued == '0 || (u_ring.job_q[idx].started
        && !u_ring.job_q[idx].encode))
        && u_ring.job_q[idx].issued <= 9'(u_ring.job_q[idx].c) && u_ring.job_q[idx].c <= 8'd2
        && (u_ring.job_q[idx].c != '0) == (u_ring.job_q[idx].arrived
        && !u_ring.job_q[idx].fetch_err)
        && (!u_ring.job_q[idx].ended || (u_ring.job_q[idx].started && u_ring.job_q[idx].encode))
        && (!u_ring.job_q[idx].rec_issued || (u_ring.job_q[idx].dispatched
        && (!u_ring.job_q[idx].started || !u_ring.job_q[idx].encode || u_ring.job_q[idx].ended)))));
    a_inv_job_encoder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (in_table && u_ring.job_q[idx].started && u_ring.job_q[idx].encode
        && !u_ring.job_q[idx].ended) == (u_ring.enc_busy_q && u_ring.enc_idx_q == idx));
    a_inv_job_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !in_table || !u_ring.job_q[idx].rec_issued || oldest);
  end

`endif

`ifdef FV_JOBQ_ORDER

  // fetches and completions walk the slots in order, each completion with its own job
  a_order_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_idx == RING_IDX_W'(fetch_slot_q) && (!fetch_fire
      || fetch_addr == RING_BASE + (AXI_ADDR_W'(fetch_slot_q) << SLOT_BYTES_W)));
  a_order_done_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_idx == RING_IDX_W'(done_slot_q));
  a_order_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_fire || (rec_addr == RING_BASE + (AXI_ADDR_W'(done_slot_q) << SLOT_BYTES_W)
      && rec.tag == TAG_W'(info_tag_q[done_slot_q])));

`endif

`ifdef FV_JOBQ_ONCE

  // a record only for a fetched job whose descriptor is in, and only one at a time
  a_once_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rec_req || (fetch_cnt_q != done_cnt_q && info_arrived_q[done_slot_q] && !rec_open_q));
  a_once_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_adv || rec_open_q);

`endif

`ifdef FV_JOBQ_ABORT

  // an abort is either dropped or claims one job of its tag, never both and never two
  logic [1:0][4:0] abort_credit_q;
  logic [1:0][1:0] abort_spend;
  logic rec_aborted;

  assign rec_aborted = (rec_fire && rec.aborted) || rec_claim;

  always_comb begin
    for (int tag = 0; tag < 2; tag++) begin
      abort_spend[tag] = 2'(rec_aborted && rec.tag == TAG_W'(tag))
          + 2'(log_abort_valid && log_abort.tag == TAG_W'(tag));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_credit_q <= '0;
    end else begin
      for (int tag = 0; tag < 2; tag++) begin
        abort_credit_q[tag] <= abort_credit_q[tag] - 5'(abort_spend[tag])
            + 5'(abort_valid_i && abort_tag_i == 1'(tag) && abort_credit_q[tag] != '1);
      end
    end
  end

  // unresolved aborts and claimed jobs without a record account for the credit
  logic [1:0][4:0] abort_held;

  always_comb begin
    for (int tag = 0; tag < 2; tag++) begin
      abort_held[tag] = 5'(u_ring.u_abort.abort_in_valid_q
          && u_ring.u_abort.abort_in_tag_q == TAG_W'(tag));
      for (int entry = 0; entry < 4; entry++) begin
        abort_held[tag] = abort_held[tag] + 5'(u_ring.u_abort.abort_q[entry].valid
            && u_ring.u_abort.abort_q[entry].tag == TAG_W'(tag));
      end
      for (int idx = 0; idx < RING_SIZE; idx++) begin
        abort_held[tag] = abort_held[tag] + 5'(u_ring.job_q[idx].valid
            && u_ring.job_q[idx].claimed && !u_ring.job_q[idx].rec_issued
            && u_ring.job_q[idx].tag == TAG_W'(tag));
      end
    end
  end

`ifdef FV_JOBQ_INV
  a_inv_abort_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_credit_q[0] >= abort_held[0] && abort_credit_q[1] >= abort_held[1]);
  a_inv_abort_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ring.u_abort.abort_in_tag_q < TAG_W'(2)
      && (!u_ring.u_abort.abort_in_valid_q || abort_valid_q != u_ring.u_abort.abort_in_waited_q)
      && (!u_ring.u_abort.abort_q[1].valid || u_ring.u_abort.abort_q[0].valid)
      && (!u_ring.u_abort.abort_q[2].valid || u_ring.u_abort.abort_q[1].valid)
      && (!u_ring.u_abort.abort_q[3].valid || u_ring.u_abort.abort_q[2].valid)
      && u_ring.u_abort.abort_q[0].tag < TAG_W'(2) && u_ring.u_abort.abort_q[1].tag < TAG_W'(2)
      && u_ring.u_abort.abort_q[2].tag < TAG_W'(2) && u_ring.u_abort.abort_q[3].tag < TAG_W'(2));
`endif

`ifdef FV_ABORT_EXACT
  // every abort ends in a claim that its record reports, or in a drop
  a_abort_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort_credit_q[0] == abort_held[0] && abort_credit_q[1] == abort_held[1]);
`endif

  a_abort_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      5'(abort_spend[0]) <= abort_credit_q[0] && 5'(abort_spend[1]) <= abort_credit_q[1]);

  // a claimed decode takes no task after the cycle of its claim
  logic [RING_SIZE-1:0] claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      for (int idx = 0; idx < RING_SIZE; idx++) begin
        claimed_q[idx] <= u_ring.job_q[idx].claimed;
      end
    end
  end

  a_abort_no_task :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !task_fire || !claimed_q[slot_t'(task_data.job)]);

`ifdef FV_JOBQ_INV
  a_inv_abort_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !task_valid || (task_ready_held_q && !claimed_q[slot_t'(task_data.job)]));
`endif

`endif

`ifdef FV_JOBQ_WINDOW

  // held aborts claim only below their P and drop within four cycles of reaching it
  localparam int unsigned ABORTS = 4;
  localparam int unsigned DROP_DELAY = 4;

  typedef logic [15:0] pos_t;

  function automatic logic pos_below(input pos_t pos, input pos_t limit);
    pos_t distance;
    distance = pos - limit;
    return distance[15];
  endfunction

  // cycles each held abort has had its P reached, following the entries as the table closes up
  logic [ABORTS-1:0] window_valid;
  logic [ABORTS-1:0] window_due;
  logic [ABORTS-1:0][2:0] window_age_q;
  logic [ABORTS-1:0][2:0] window_age_next;

  always_comb begin
    int unsigned fill;
    window_age_next = '0;
    fill = 0;
    for (int entry = 0; entry < ABORTS; entry++) begin
      window_valid[entry] = u_ring.u_abort.abort_q[entry].valid;
      window_due[entry] = window_valid[entry]
          && !pos_below(u_ring.proc_pos_q, u_ring.u_abort.abort_q[entry].pos);
      if (window_valid[entry] && !u_ring.u_abort.abort_remove[entry]) begin
        window_age_next[fill] = window_due[entry] ? window_age_q[entry] + 3'd1 : 3'd0;
        fill++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_age_q <= '0;
    end else begin
      window_age_q <= window_age_next;
    end
  end

  // a claim at the take goes to an arrived job, a claim at an arrival to its own tag
  logic window_take_ok;
  logic window_arrive_ok;
  logic window_drop_ok;

  always_comb begin
    window_take_ok = 1'b1;
    for (int idx = 0; idx < RING_SIZE; idx++) begin
      if (u_ring.abort_job_hit[idx] && !pos_below(u_ring.done_pos_q
          + 16'(slot_t'(slot_t'(idx) - done_slot_q)), u_ring.u_abort.abort_in_pos_q)) begin
        window_take_ok = 1'b0;
      end
    end
    window_arrive_ok = 1'b1;
    window_drop_ok = 1'b1;
    for (int entry = 0; entry < ABORTS; entry++) begin
      if (u_ring.u_abort.arrive_hit[entry] && !(window_valid[entry] && desc_valid_i
          && !desc_err_i && u_ring.u_abort.abort_q[entry].tag == desc.tag
          && pos_below(u_ring.proc_pos_q, u_ring.u_abort.abort_q[entry].pos))) begin
        window_arrive_ok = 1'b0;
      end
      if (window_due[entry] && window_age_q[entry] >= 3'(DROP_DELAY)) begin
        window_drop_ok = 1'b0;
      end
    end
  end

  a_window_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_take_ok);
  a_window_arrive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_arrive_ok && u_ring.arrive_claim == (u_ring.u_abort.arrive_hit != '0));
  a_window_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_drop_ok);

`ifdef FV_JOBQ_INV

  // an abort being taken lies between the done and producer positions, a held one is at
  // most four arrivals ahead or one more behind than the cycles it has waited, because an
  // arrival can meet the take of an abort whose P it reaches, and an entry at
  // index e has waited at most 3 - e cycles
  logic window_inv_ok;

  always_comb begin
    window_inv_ok = !u_ring.u_abort.abort_in_valid_q
        || (16'(u_ring.u_abort.abort_in_pos_q - u_ring.done_pos_q)
        <= 16'(u_ring.prod_pos_q - u_ring.done_pos_q)
        && abort_valid_q != u_ring.u_abort.abort_in_waited_q);
    for (int entry = 0; entry < ABORTS; entry++) begin
      if (entry + 1 < ABORTS && window_valid[entry+1] && !window_valid[entry]) begin
        window_inv_ok = 1'b0;
      end
      if (window_due[entry]) begin
        if (int'(window_age_q[entry]) + entry > ABORTS - 1 || 16'(u_ring.proc_pos_q
            - u_ring.u_abort.abort_q[entry].pos) > 16'(window_age_q[entry]) + 16'd1) begin
          window_inv_ok = 1'b0;
        end
      end else if (window_age_q[entry] != '0 || (window_valid[entry]
          && 16'(u_ring.u_abort.abort_q[entry].pos - u_ring.proc_pos_q)
          > 16'(u_ring.prod_pos_q - u_ring.proc_pos_q))) begin
        window_inv_ok = 1'b0;
      end
    end
  end

  a_inv_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_inv_ok);

`endif

`endif

`ifdef FV_JOBQ_DISPATCH

  // jobs start in ring order over both engines, a fenced one after every earlier completion
  logic  started_q;
  slot_t start_slot_q;
  logic  start_encode_q;
  logic  dec_offer;
  logic  enc_offer;
  slot_t offer_slot;
  cnt_t  offer_age;
  cnt_t  start_age;

  assign dec_offer  = task_valid && task_data.first_cb;
  assign enc_offer  = enc_job_valid;
  assign offer_slot = enc_offer ? slot_t'(enc_job.slot) : slot_t'(task_data.slot);
  assign offer_age  = info_pos_q[offer_slot] - done_cnt_q;
  assign start_age  = info_pos_q[start_slot_q] - done_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      start_slot_q <= '0;
      start_encode_q <= 1'b0;
    end else begin
      if ((dec_offer && task_fire) || enc_fire) begin
        started_q <= 1'b1;
        start_slot_q <= offer_slot;
        start_encode_q <= enc_fire;
      end else if (done_adv && start_slot_q == done_slot_q) begin
        started_q <= 1'b0;
      end
    end
  end

`ifdef FV_JOBQ_INV

  // the last start is the newest job that has shown its start at the ports
  logic [RING_SIZE-1:0] port_started;
  cnt_t [RING_SIZE-1:0] job_age;

  always_comb begin
    for (int idx = 0; idx < RING_SIZE; idx++) begin
      job_age[idx] = cnt_t'(slot_t'(slot_t'(idx) - done_slot_q));
      port_started[idx] = job_age[idx] < fetch_cnt_q - done_cnt_q && u_ring.job_q[idx].started
          && (u_ring.job_q[idx].encode
          ? !(u_ring.u_disp.state_q == 3'd4 && slot_t'(idx) == slot_t'(u_ring.disp_pos_q))
          : u_ring.job_q[idx].issued != '0);
    end
  end

  a_inv_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q == (port_started != '0) && (!started_q || (port_started[start_slot_q]
      && start_encode_q == u_ring.job_q[start_slot_q].encode)));
  for (genvar idx = 0; idx < RING_SIZE; idx++) begin : gen_inv_start
    a_inv_start_newest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !started_q || !port_started[idx] || job_age[idx] <= job_age[start_slot_q]);
  end
  a_inv_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_ring.u_disp.state_q == 3'd0 || u_ring.u_disp.state_q == 3'd5
      || (info_fence_q[slot_t'(u_ring.disp_pos_q)] == u_ring.u_disp.desc_q.fence
      && (!(u_ring.u_disp.state_q == 3'd3 || u_ring.u_disp.state_q == 3'd4)
      || !u_ring.u_disp.desc_q.fence || u_ring.disp_pos_q == u_ring.done_pos_q)));

`endif

  a_dispatch_one_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(task_valid && enc_job_valid));
  a_dispatch_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dec_offer || enc_offer) || (offer_age < fetch_cnt_q - done_cnt_q
      && info_arrived_q[offer_slot] && !info_fetch_err_q[offer_slot]));
  a_dispatch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dec_offer || enc_offer) || !started_q || offer_age > start_age);
  a_dispatch_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dec_offer || enc_offer) || !info_fence_q[offer_slot] || offer_age == '0);
  a_dispatch_tasks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !task_valid || task_data.first_cb
      || (started_q && !start_encode_q && slot_t'(task_data.slot) == start_slot_q));

`endif

`ifdef FV_JOBQ_PROGRESS
`ifdef FV_JOBQ_INV

  // induction invariants of the environment, the open tasks of each job being those that its
  // decode has issued and not finished, in the order of the jobs in the ring
  logic [RING_SIZE-1:0] dec_live;
  logic [RING_SIZE-1:0] dec_newest;
  logic [RING_SIZE-1:0][TASK_CNT_W-1:0] job_open;
  logic [RING_SIZE-1:0][TASK_CNT_W-1:0] job_fifo;
  logic fifo_ordered;

  always_comb begin
    for (int idx = 0; idx < RING_SIZE; idx++) begin
      dec_live[idx] = u_ring.job_q[idx].valid && u_ring.job_q[idx].started
          && !u_ring.job_q[idx].encode;
    end
    for (int idx = 0; idx < RING_SIZE; idx++) begin
      dec_newest[idx] = dec_live[idx];
      for (int other = 0; other < RING_SIZE; other++) begin
        if (dec_live[other] && slot_t'(slot_t'(other) - done_slot_q)
            > slot_t'(slot_t'(idx) - done_slot_q)) begin
          dec_newest[idx] = 1'b0;
        end
      end
    end
    job_open = '0;
    job_fifo = '0;
    for (int idx = 0; idx < RING_SIZE; idx++) begin
      if (dec_live[idx]) begin
        job_open[idx] = TASK_CNT_W'(u_ring.job_q[idx].issued - u_ring.job_q[idx].finished);
      end
    end
    for (int entry = 0; entry < TASKS_MAX; entry++) begin
      if (entry < int'(task_count_q)) begin
        job_fifo[slot_t'(task_fifo_q[entry].job)] = job_fifo[slot_t'(task_fifo_q[entry].job)]
            + TASK_CNT_W'(1);
      end
    end
    fifo_ordered = 1'b1;
    for (int entry = 0; entry < TASKS_MAX; entry++) begin
      if (entry < int'(task_count_q) && task_fifo_q[entry].job >= JOB_IDX_W'(RING_SIZE)) begin
        fifo_ordered = 1'b0;
      end
      if (entry + 1 < int'(task_count_q) && slot_t'(slot_t'(task_fifo_q[entry].job) - done_slot_q)
          > slot_t'(slot_t'(task_fifo_q[entry+1].job) - done_slot_q)) begin
        fifo_ordered = 1'b0;
      end
    end
  end

  a_inv_env_tasks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      task_count_q <= TASKS_MAX && job_fifo == job_open && fifo_ordered);
  a_inv_env_decodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      disp_state != DS_DISPATCH || dec_newest[disp_slot]);
  for (genvar idx = 0; idx < RING_SIZE; idx++) begin : gen_inv_env
    a_inv_env_decode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_ring.job_q[idx].finished <= u_ring.job_q[idx].issued
        && (!u_ring.job_q[idx].rec_issued || u_ring.job_q[idx].finished == u_ring.job_q[idx].issued));
  end
  a_inv_env_encoder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_ring.enc_busy_q || enc_in_q || u_ring.u_disp.state_q == DS_OFFER);

  // Cycles left to the oldest job's completion with every response at its bound, counted to
  // the cycle of the record response. The stages below add up to 29 from a descriptor just
  // requested, so the bound holds with one cycle to spare.
  localparam int unsigned TAIL = 6;
  localparam int unsigned DISPATCH_ENTRY = 20;
  localparam int unsigned WAIT_LEFT = DISPATCH_ENTRY + 1;
  localparam int unsigned SETUP_DONE_LEFT = WAIT_LEFT + 1;
  localparam int unsigned SETUP_WAIT = 3;
  localparam int unsigned ENC_LEFT = ENC_DONE_WAIT + 1 + TAIL;

  typedef struct packed {
    logic valid;
    logic arrived;
    logic fetch_err;
    logic dispatched;
    logic started;
    logic encode;
    logic claimed;
    logic axi_error;
    logic [8:0] issued;
    logic [8:0] finished;
    logic [7:0] c;
  } oldest_t;

  oldest_t oldest;
  int unsigned left;
  int unsigned last_fire;
  int unsigned dispatched_at;
  int unsigned fires;
  int unsigned cb_end;
  int unsigned idle_at;
  logic cb_any;

  always_comb begin
    oldest.valid = u_ring.job_q[done_slot_q].valid;
    oldest.arrived = u_ring.job_q[done_slot_q].arrived;
    oldest.fetch_err = u_ring.job_q[done_slot_q].fetch_err;
    oldest.dispatched = u_ring.job_q[done_slot_q].dispatched;
    oldest.started = u_ring.job_q[done_slot_q].started;
    oldest.encode = u_ring.job_q[done_slot_q].encode;
    oldest.claimed = u_ring.job_q[done_slot_q].claimed;
    oldest.axi_error = u_ring.job_q[done_slot_q].axi_error;
    oldest.issued = u_ring.job_q[done_slot_q].issued;
    oldest.finished = u_ring.job_q[done_slot_q].finished;
    oldest.c = u_ring.job_q[done_slot_q].c;

    // task fires still to come and when the dispatcher lets go of the job
    fires = 0;
    last_fire = 0;
    dispatched_at = 0;
    if (!oldest.dispatched && disp_state == DS_DISPATCH) begin
      if (u_ring.u_disp.task_valid_q) begin
        fires = 1;
        last_fire = task_ready_held_q ? 0 : TASK_WAIT - int'(task_wait_q);
        dispatched_at = last_fire + (u_ring.u_disp.task_q.last_cb ? 1 : 2);
        if (!u_ring.u_disp.task_q.last_cb && !(oldest.claimed || oldest.axi_error)) begin
          fires = 2;
          last_fire = last_fire + TASK_WAIT + 2;
          dispatched_at = last_fire + 1;
        end
      end else if (oldest.claimed || oldest.axi_error || oldest.issued >= 9'(oldest.c)) begin
        dispatched_at = 1;
      end else begin
        fires = int'(oldest.c) - int'(oldest.issued);
        last_fire = TASK_WAIT - int'(task_wait_q) + 1 + (fires - 1) * (TASK_WAIT + 2);
        dispatched_at = last_fire + 1;
      end
    end

    // code-block completions of the job, its own tasks being at the head of the queue
    cb_any = oldest.issued != oldest.finished || fires != 0;
    cb_end = 0;
    if (oldest.issued != oldest.finished) begin
      cb_end = CB_WAIT - int'(cb_wait_q) + (int'(oldest.issued - oldest.finished) - 1)
          * (CB_WAIT + 1);
    end
    for (int fire = 0; fire < 2; fire++) begin
      if (fire < int'(fires)) begin
        int unsigned at;
        at = last_fire - (int'(fires) - 1 - fire) * (TASK_WAIT + 2) + 1;
        if (oldest.issued != oldest.finished || fire != 0) begin
          at = at > cb_end + 1 ? at : cb_end + 1;
        end
        cb_end = at + CB_WAIT;
      end
    end
    if (!oldest.started) begin
      idle_at = 0;
    end else if (cb_any) begin
      idle_at = cb_end + IDLE_WAIT + 1;
    end else begin
      idle_at = idle_hold_q[done_slot_q] ? 0 : IDLE_WAIT - int'(idle_wait_q[done_slot_q]);
    end

    if (rec_open_q) begin
      left = RESP_WAIT - int'(resp_wait_q);
    end else if (rec_req) begin
      left = REC_WAIT - int'(rec_wait_q) + 1 + RESP_WAIT;
    end else if (u_ring.done_ready) begin
      left = TAIL;
    end else if (!oldest.arrived) begin
      left = DESC_WAIT - int'(desc_wait_q) + 1 + SETUP_WAIT + 1 + SETUP_DONE_LEFT;
    end else if (!oldest.dispatched && disp_state == DS_IDLE) begin
      left = 2 + SETUP_WAIT + 1 + SETUP_DONE_LEFT;
    end else if (!oldest.dispatched && disp_state == DS_LOAD) begin
      left = 1 + SETUP_WAIT + 1 + SETUP_DONE_LEFT;
    end else if (!oldest.dispatched && disp_state == DS_SETUP) begin
      left = (u_ring.u_disp.setup_start_q ? SETUP_WAIT + 1
          : SETUP_WAIT - int'(u_ring.u_disp.u_setup.wait_q)) + SETUP_DONE_LEFT;
    end else if (!oldest.dispatched && disp_state == DS_WAIT) begin
      left = WAIT_LEFT;
    end else if (!oldest.dispatched && disp_state == DS_OFFER) begin
      left = ENC_WAIT - int'(enc_wait_q) + 1 + ENC_LEFT;
    end else if (oldest.started && oldest.encode) begin
      left = ENC_DONE_WAIT - int'(enc_done_wait_q) + 1 + TAIL;
    end else begin
      left = (dispatched_at > idle_at ? dispatched_at : idle_at) + TAIL;
    end
  end

  a_inv_progress_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_cnt_q == done_cnt_q || (32'(oldest_age_q) + left <= PROGRESS_BOUND
      && (oldest.arrived || burst_cnt_q != '0)));

`endif

`endif

endmodule
