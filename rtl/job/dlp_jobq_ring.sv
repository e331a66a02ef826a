module dlp_jobq_ring
  import dlp_pkg::*;
#(
    parameter logic RING_HI = 1'b0,
    // job-table entries, a power of two
    parameter int unsigned JOBS = 8,
    parameter int unsigned FETCH_BURSTS = 2,
    parameter int unsigned CHECK_DELAY = 29
) (
    input logic clk_i,
    input logic rst_ni,

    // ring registers
    input  logic [AXI_ADDR_W-1:0]               regs_ring_base_i,
    input  logic [RING_IDX_W-1:0]               regs_ring_size_i,
    input  logic                                regs_ring_clear_i,
    input  logic                                regs_db_valid_i,
    input  logic [RING_IDX_W-1:0]               regs_db_count_i,
    input  logic                                regs_abort_valid_i,
    input  logic [     TAG_W-1:0]               regs_abort_tag_i,
    input  logic [           1:0][OFFSET_W-1:0] regs_oms_offset_i,
    input  logic [ LATENCY_W-1:0]               regs_mem_latency_i,
    output logic [RING_IDX_W-1:0]               ring_fetch_idx_o,
    output logic [RING_IDX_W-1:0]               ring_done_idx_o,
    output logic                                ring_done_adv_o,
    output logic                                ring_running_o,

    // budget clock of the high ring
    input  logic hi_clock_run_i,
    output logic clock_run_o,

    // descriptor fetch
    output logic                       fetch_req_o,
    output logic      [AXI_ADDR_W-1:0] fetch_addr_o,
    output logic      [BEAT_LEN_W-1:0] fetch_len_o,
    input  logic                       fetch_grant_i,
    input  logic                       desc_valid_i,
    input  dlp_desc_t                  desc_i,
    input  logic                       desc_err_i,
    input  logic                       desc_last_i,

    // code-block tasks
    output logic         task_valid_o,
    input  logic         task_ready_i,
    output dlp_cb_task_t task_o,

    // code-block completions
    input logic         cb_done_valid_i,
    input dlp_cb_done_t cb_done_i,

    // encode jobs
    output logic          enc_job_valid_o,
    input  logic          enc_job_ready_i,
    output dlp_enc_job_t  enc_job_o,
    output logic          enc_abort_o,
    input  logic          enc_done_valid_i,
    input  dlp_enc_done_t enc_done_i,
    output logic          enc_busy_o,

    // AXI outcome
    input  logic [      JOBS-1:0] wr_idle_i,
    input  logic                  rd_err_i,
    input  logic [RING_IDX_W-1:0] rd_err_slot_i,
    input  logic                  wr_err_i,
    input  logic                  wr_err_enc_i,
    input  logic [ JOB_IDX_W-1:0] wr_err_job_i,
    output logic [     TAG_W-1:0] rd_err_tag_o,
    output logic [     TAG_W-1:0] wr_err_tag_o,

    // job record
    output logic                          rec_req_o,
    output dlp_job_rec_t                  rec_o,
    output logic         [AXI_ADDR_W-1:0] rec_addr_o,
    input  logic                          rec_grant_i,
    input  logic                          rec_issue_i,
    input  logic                          rec_pending_i,
    output logic                          rec_claim_o,
    input  logic                          rec_resp_valid_i,
    input  logic                          rec_resp_err_i,

    // error log events
    output logic           log_fetch_valid_o,
    output dlp_err_entry_t log_fetch_o,
    output logic           log_desc_valid_o,
    output dlp_err_entry_t log_desc_o,
    output logic           log_abort_valid_o,
    output dlp_err_entry_t log_abort_o,
    output logic           log_rec_valid_o,
    output dlp_err_entry_t log_rec_o,
    output logic           log_late_valid_o,
    output dlp_err_entry_t log_late_o
);

  localparam int unsigned POS_W = 16;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned BURST_CNT_W = $clog2(FETCH_BURSTS + 1);
  localparam int unsigned BEAT_CNT_W = BEAT_LEN_W + 1;
  localparam int unsigned BLOCK_SLOTS_W = 3;
  localparam int unsigned CB_CNT_W = CB_W + 1;
  localparam int unsigned SLOT_BYTES_W = 6;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [JOB_W-1:0] job_idx_t;
  typedef logic [BEAT_CNT_W-1:0] beat_cnt_t;

  if ((JOBS & (JOBS - 1)) != 0 || JOBS > (1 << JOB_IDX_W)) begin : g_jobs_power_of_two
    $error("dlp_jobq_ring: JOBS must be a power of two that the job index holds");
  end

  typedef struct packed {
    logic valid;
    logic arrived;
    logic fetch_err;
    logic [RING_IDX_W-1:0] slot;
    logic [7:0] opcode;
    logic [TAG_W-1:0] tag;
    logic [BUDGET_W-1:0] budget;
    logic [CB_W-1:0] c;
    logic [ITER_W-1:0] cap;
    logic encode;
    logic claimed;
    logic checked;
    logic desc_error;
    logic budget_hit;
    logic axi_error;
    logic tb_crc_pass;
    logic started;
    logic [CB_CNT_W-1:0] issued;
    logic [CB_CNT_W-1:0] finished;
    logic dispatched;
    logic ended;
    logic rec_issued;
    logic overrun;
  } job_t;

  // ring positions, counted without wrap, and a job sits in table entry position mod JOBS
  pos_t prod_pos_q;
  pos_t fetch_pos_q;
  pos_t proc_pos_q;
  pos_t done_pos_q;
  pos_t take_pos_q;
  pos_t disp_pos_q;
  logic [RING_IDX_W-1:0] fetch_idx_q;
  logic [RING_IDX_W-1:0] done_idx_q;
  logic [BURST_CNT_W-1:0] bursts_q;
  logic ring_pending;
  job_idx_t alloc_idx;
  job_idx_t proc_idx;
  job_idx_t done_idx;
  job_idx_t take_idx;
  job_idx_t disp_idx;

  job_t [JOBS-1:0] job_q;

  assign ring_pending = prod_pos_q != done_pos_q;
  assign alloc_idx = fetch_pos_q[JOB_W-1:0];
  assign proc_idx = proc_pos_q[JOB_W-1:0];
  assign done_idx = done_pos_q[JOB_W-1:0];
  assign take_idx = take_pos_q[JOB_W-1:0];
  assign disp_idx = disp_pos_q[JOB_W-1:0];

  // fetch ahead into free entries, one burst up to the ring's end or a 512-byte boundary
  function automatic beat_cnt_t beats_of(input logic [POS_W-1:0] count);
    return (count >= POS_W'(BURST_BEATS_MAX)) ? beat_cnt_t'(BURST_BEATS_MAX) : beat_cnt_t'(count);
  endfunction

  pos_t fetch_unfetched;
  pos_t fetch_free;
  logic [BLOCK_SLOTS_W-1:0] fetch_block_slot;
  beat_cnt_t fetch_count;
  logic [RING_IDX_W-1:0] fetch_idx_next;
  logic [RING_IDX_W-1:0] done_idx_next;
  logic desc_arrive;

  assign fetch_unfetched = prod_pos_q - fetch_pos_q;
  assign fetch_free = pos_t'(JOBS) - (fetch_pos_q - done_pos_q);
  assign fetch_block_slot = regs_ring_base_i[SLOT_BYTES_W+:BLOCK_SLOTS_W]
      + fetch_idx_q[BLOCK_SLOTS_W-1:0];

  always_comb begin
    beat_cnt_t limit;
    fetch_count = beat_cnt_t'(BURST_BEATS_MAX) - beat_cnt_t'(fetch_block_slot);
    limit = beats_of(fetch_unfetched);
    if (limit < fetch_count) begin
      fetch_count = limit;
    end
    limit = beats_of(fetch_free);
    if (limit < fetch_count) begin
      fetch_count = limit;
    end
    limit = beats_of(POS_W'(regs_ring_size_i - fetch_idx_q));
    if (limit < fetch_count) begin
      fetch_count = limit;
    end
  end

  assign fetch_req_o = fetch_unfetched != '0 && fetch_free != '0
      && bursts_q < BURST_CNT_W'(FETCH_BURSTS) && regs_ring_size_i != '0;
  assign fetch_addr_o = regs_ring_base_i + (AXI_ADDR_W'(fetch_idx_q) << SLOT_BYTES_W);
  assign fetch_len_o = BEAT_LEN_W'(fetch_count - 1'b1);
  assign fetch_idx_next = (fetch_idx_q + RING_IDX_W'(fetch_count) == regs_ring_size_i) ? '0
      : fetch_idx_q + RING_IDX_W'(fetch_count);
  assign done_idx_next = (done_idx_q + 1'b1 == regs_ring_size_i) ? '0 : done_idx_q + 1'b1;
  assign desc_arrive = desc_valid_i && !desc_err_i;

  // hand the jobs to the dispatcher in ring order, a descriptor that arrives now directly
  logic disp_idle;
  logic take_arrived;
  logic take_arriving;
  logic take_ready;
  logic take_fetch_err;
  logic take_now;
  logic take_stored;
  logic take_any;
  logic [RING_IDX_W-1:0] take_slot;

  assign take_arrived = take_pos_q != proc_pos_q;
  assign take_arriving = desc_valid_i && take_pos_q == proc_pos_q;
  assign take_ready = disp_idle && (take_arrived || take_arriving);
  assign take_fetch_err = take_arrived ? job_q[take_idx].fetch_err : desc_err_i;
  assign take_now = take_ready && !take_arrived && !desc_err_i;
  assign take_stored = take_ready && take_arrived && !take_fetch_err;
  assign take_any = take_now || take_stored;
  assign take_slot = job_q[take_idx].slot;

  // descriptors wait for the dispatcher in the table, which a later fetch never overwrites
  dlp_desc_t stored_desc;

  dlp_ram_1r1w #(
      .WIDTH($bits(dlp_desc_t)),
      .DEPTH(JOBS)
  ) u_desc_ram (
      .clk_i    (clk_i),
      .wr_en_i  (desc_arrive),
      .wr_addr_i(proc_idx),
      .wr_data_i(desc_i),
      .rd_en_i  (take_stored),
      .rd_addr_i(take_idx),
      .rd_data_o(stored_desc)
  );

  // encoder in use
  logic enc_busy_q;
  job_idx_t enc_idx_q;

  // field check, one arrival per cycle with a fixed delay
  logic verdict_valid;
  logic verdict_ok;
  job_idx_t verdict_idx;

  dlp_jobq_check #(
      .JOB_W(JOB_W),
      .DELAY(CHECK_DELAY)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .arrive_i       (desc_arrive),
      .desc_i         (desc_i),
      .job_i          (proc_idx),
      .verdict_valid_o(verdict_valid),
      .verdict_ok_o   (verdict_ok),
      .verdict_job_o  (verdict_idx)
  );

  // dispatch in ring order
  logic setup_done;
  logic setup_budget_ok;
  logic [ITER_W-1:0] setup_cap;
  logic dec_start;
  logic enc_start;
  logic task_fire;
  logic disp_close;
  logic fence_clear;

  assign fence_clear = done_pos_q == disp_pos_q;

  dlp_jobq_disp #(
      .RING_HI(RING_HI)
  ) u_disp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_oms_offset_i (regs_oms_offset_i),
      .regs_mem_latency_i(regs_mem_latency_i),
      .take_now_i        (take_now),
      .take_stored_i     (take_stored),
      .desc_i            (desc_i),
      .stored_desc_i     (stored_desc),
      .take_slot_i       (take_slot),
      .idle_o            (disp_idle),
      .job_checked_i     (job_q[disp_idx].checked),
      .job_desc_ok_i     (!job_q[disp_idx].desc_error),
      .job_claimed_i     (job_q[disp_idx].claimed),
      .job_axi_error_i   (job_q[disp_idx].axi_error),
      .fence_clear_i     (fence_clear),
      .enc_room_i        (!enc_busy_q),
      .job_idx_i         (JOB_IDX_W'(disp_idx)),
      .setup_done_o      (setup_done),
      .setup_budget_ok_o (setup_budget_ok),
      .setup_cap_o       (setup_cap),
      .dec_start_o       (dec_start),
      .enc_start_o       (enc_start),
      .task_fire_o       (task_fire),
      .close_o           (disp_close),
      .task_valid_o      (task_valid_o),
      .task_ready_i      (task_ready_i),
      .task_o            (task_o),
      .enc_job_valid_o   (enc_job_valid_o),
      .enc_job_ready_i   (enc_job_ready_i),
      .enc_job_o         (enc_job_o)
  );

  // decode completions and write errors by job index, a read error by the slot of its burst
  logic [JOBS-1:0] cb_done_hit;
  logic [JOBS-1:0] rd_err_hit;
  logic [JOBS-1:0] wr_err_hit;
  job_idx_t wr_err_idx;

  always_comb begin
    wr_err_idx = enc_idx_q;
    for (int unsigned idx = 0; idx < JOBS; idx++) begin
      logic dec_live;
      dec_live = job_q[idx].valid && job_q[idx].started && !job_q[idx].encode;
      cb_done_hit[idx] = cb_done_valid_i && cb_done_i.job == JOB_IDX_W'(idx) && dec_live;
      rd_err_hit[idx] = rd_err_i && job_q[idx].valid && job_q[idx].slot == rd_err_slot_i;
      wr_err_hit[idx] = wr_err_i && (wr_err_enc_i ? enc_idx_q == job_idx_t'(idx)
          : wr_err_job_i == JOB_IDX_W'(idx) && dec_live);
      if (!wr_err_enc_i && wr_err_job_i == JOB_IDX_W'(idx)) begin
        wr_err_idx = job_idx_t'(idx);
      end
    end
  end

  // aborts
  logic [JOBS-1:0] job_claimable;
  logic [JOBS-1:0][TAG_W-1:0] job_tag;
  logic [JOBS-1:0] abort_job_hit;
  logic arrive_claim;
  logic abort_drop;
  logic [TAG_W-1:0] abort_drop_tag;

  always_comb begin
    for (int unsigned idx = 0; idx < JOBS; idx++) begin
      job_claimable[idx] = job_q[idx].valid && job_q[idx].arrived && !job_q[idx].fetch_err
          && !job_q[idx].claimed && !job_q[idx].rec_issued;
      // a granted record can still take the aborted bit until its AW is issued
      if (rec_pending_i && done_idx == job_idx_t'(idx) && !job_q[idx].fetch_err
          && !job_q[idx].claimed) begin
        job_claimable[idx] = 1'b1;
      end
      job_tag[idx] = job_q[idx].tag;
    end
  end

  dlp_jobq_abort #(
      .POS_W(POS_W),
      .JOBS (JOBS)
  ) u_abort (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_abort_valid_i(regs_abort_valid_i),
      .regs_abort_tag_i  (regs_abort_tag_i),
      .prod_pos_i        (prod_pos_q),
      .proc_pos_i        (proc_pos_q),
      .desc_valid_i      (desc_valid_i),
      .desc_arrive_i     (desc_arrive),
      .desc_tag_i        (desc_i.tag),
      .job_claimable_i   (job_claimable),
      .job_tag_i         (job_tag),
      .head_i            (done_idx),
      .job_hit_o         (abort_job_hit),
      .arrive_claim_o    (arrive_claim),
      .drop_valid_o      (abort_drop),
      .drop_tag_o        (abort_drop_tag)
  );

  // the encoder stops starting code blocks after an abort or an error of its job
  assign enc_abort_o = enc_busy_q && (job_q[enc_idx_q].claimed || job_q[enc_idx_q].axi_error);
  assign enc_busy_o  = enc_busy_q;

  // budget clock
  logic [BUDGET_W-1:0] clock_q;
  logic clock_run;
  logic complete;

  assign clock_run   = ring_pending && (RING_HI || !hi_clock_run_i);
  assign clock_run_o = ring_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
    end else if (complete) begin
      clock_q <= '0;
    end else if (clock_run) begin
      clock_q <= clock_q + 1'b1;
    end
  end

  // completion in ring order, once the job has left its engine
  job_t done_job;
  logic done_ended;
  logic done_ready;
  logic done_ready_q;
  logic budget_known;
  logic late;
  logic overrun_q;
  logic done_claimed;
  logic cb_done_unused;

  assign done_job = job_q[done_idx];
  assign budget_known = done_job.arrived && !done_job.fetch_err;
  assign done_ended = !done_job.started || (done_job.encode ? done_job.ended
      : done_job.finished == done_job.issued && wr_idle_i[done_idx]);
  assign done_ready = done_job.valid && done_job.arrived && done_job.dispatched && done_ended
      && !done_job.rec_issued;
  assign rec_req_o = done_ready && done_ready_q;
  assign rec_addr_o = regs_ring_base_i + (AXI_ADDR_W'(done_job.slot) << SLOT_BYTES_W);
  assign complete = rec_resp_valid_i;
  assign cb_done_unused = ^{cb_done_i.prio, done_job.checked};
  assign late = overrun_q && !done_job.overrun;
  assign done_claimed = done_job.claimed || abort_job_hit[done_idx];
  assign rec_claim_o = abort_job_hit[done_idx] && done_job.rec_issued;

  // the write response arrives one cycle after its B handshake, so the clock is compared as it read
  // in the cycle of the handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ready_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      done_ready_q <= done_ready;
      overrun_q <= rec_o.budget_overrun;
    end
  end

  always_comb begin
    rec_o = '0;
    rec_o.opcode = done_job.opcode;
    rec_o.tag = done_job.tag;
    rec_o.axi_error = done_job.axi_error || done_job.fetch_err;
    rec_o.aborted = done_claimed;
    rec_o.desc_error = done_job.desc_error;
    rec_o.budget_hit = done_job.budget_hit;
    rec_o.tb_crc_pass = done_job.tb_crc_pass && !done_claimed && !done_job.axi_error
        && !done_job.desc_error && done_job.finished == CB_CNT_W'(done_job.c);
    rec_o.budget_overrun = budget_known && clock_q > done_job.budget;
    rec_o.tb_crc_na = done_job.encode;
    rec_o.done = 1'b1;
    rec_o.cycles = clock_q;
    rec_o.cap = done_job.cap;
  end

  // job table, a grant takes one entry per beat of its burst
  logic enc_done_err;
  logic cb_done_err;
  job_idx_t [JOBS-1:0] alloc_age;
  logic [JOBS-1:0] alloc_hit;

  always_comb begin
    for (int unsigned idx = 0; idx < JOBS; idx++) begin
      alloc_age[idx] = job_idx_t'(idx) - alloc_idx;
      alloc_hit[idx] = fetch_grant_i && int'(alloc_age[idx]) < int'(fetch_count);
    end
  end

  assign enc_done_err = enc_done_i.read_error || enc_done_i.write_error;
  assign cb_done_err  = cb_done_i.rec.read_error || cb_done_i.write_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < JOBS; idx++) begin
        if (alloc_hit[idx]) begin
          job_q[idx] <= '0;
          job_q[idx].valid <= 1'b1;
          job_q[idx].slot <= fetch_idx_q + RING_IDX_W'(alloc_age[idx]);
        end else if (complete && done_idx == job_idx_t'(idx)) begin
          job_q[idx].valid <= 1'b0;
        end else begin
          if (desc_valid_i && proc_idx == job_idx_t'(idx)) begin
            job_q[idx].arrived <= 1'b1;
            if (desc_err_i) begin
              job_q[idx].fetch_err  <= 1'b1;
              job_q[idx].dispatched <= 1'b1;
            end else begin
              job_q[idx].opcode <= desc_i.opcode;
              job_q[idx].encode <= desc_i.opcode == OP_ENCODE;
              job_q[idx].tag <= desc_i.tag;
              job_q[idx].budget <= desc_i.budget;
              job_q[idx].c <= desc_i.c;
              job_q[idx].claimed <= arrive_claim;
            end
          end
          if (abort_job_hit[idx]) begin
            job_q[idx].claimed <= 1'b1;
          end
          if (verdict_valid && verdict_idx == job_idx_t'(idx)) begin
            job_q[idx].checked <= 1'b1;
            job_q[idx].desc_error <= !verdict_ok;
          end
          if (disp_idx == job_idx_t'(idx)) begin
            if (setup_done) begin
              job_q[idx].cap <= job_q[idx].desc_error ? '0 : setup_cap;
              job_q[idx].budget_hit <= !job_q[idx].desc_error && !setup_budget_ok;
            end
            if (dec_start || enc_start) begin
              job_q[idx].started <= 1'b1;
            end
            if (task_fire) begin
              job_q[idx].issued <= job_q[idx].issued + 1'b1;
            end
            if (disp_close) begin
              job_q[idx].dispatched <= 1'b1;
            end
          end
          if (cb_done_hit[idx]) begin
            job_q[idx].finished <= job_q[idx].finished + 1'b1;
            if (cb_done_i.rec.budget_hit) begin
              job_q[idx].budget_hit <= 1'b1;
            end
            if (cb_done_i.last_cb) begin
              job_q[idx].tb_crc_pass <= cb_done_i.tb_crc_pass;
            end
          end
          if (enc_done_valid_i && enc_idx_q == job_idx_t'(idx)) begin
            job_q[idx].ended <= 1'b1;
          end
          if ((cb_done_hit[idx] && cb_done_err) || rd_err_hit[idx] || wr_err_hit[idx]
              || (enc_done_valid_i && enc_idx_q == job_idx_t'(idx) && enc_done_err)) begin
            job_q[idx].axi_error <= 1'b1;
          end
          if (rec_grant_i && done_idx == job_idx_t'(idx)) begin
            job_q[idx].rec_issued <= 1'b1;
          end
          if (rec_issue_i && done_idx == job_idx_t'(idx)) begin
            job_q[idx].overrun <= rec_o.budget_overrun;
          end
        end
      end
    end
  end

  always_comb begin
    rd_err_tag_o = '0;
    for (int unsigned idx = 0; idx < JOBS; idx++) begin
      if (rd_err_hit[idx]) begin
        rd_err_tag_o = job_q[idx].tag;
      end
    end
  end

  assign wr_err_tag_o = job_q[wr_err_idx].tag;

  // encoder state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_busy_q <= 1'b0;
      enc_idx_q  <= '0;
    end else if (enc_start) begin
      enc_busy_q <= 1'b1;
      enc_idx_q  <= disp_idx;
    end else if (enc_done_valid_i) begin
      enc_busy_q <= 1'b0;
    end
  end

  // indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_pos_q  <= '0;
      fetch_pos_q <= '0;
      proc_pos_q  <= '0;
      done_pos_q  <= '0;
      take_pos_q  <= '0;
      disp_pos_q  <= '0;
      fetch_idx_q <= '0;
      done_idx_q  <= '0;
      bursts_q    <= '0;
    end else begin
      if (regs_db_valid_i) begin
        prod_pos_q <= prod_pos_q + pos_t'(regs_db_count_i);
      end
      if (fetch_grant_i) begin
        fetch_pos_q <= fetch_pos_q + pos_t'(fetch_count);
        fetch_idx_q <= fetch_idx_next;
      end else if (regs_ring_clear_i) begin
        fetch_idx_q <= '0;
      end
      if (fetch_grant_i != (desc_valid_i && desc_last_i)) begin
        bursts_q <= fetch_grant_i ? bursts_q + 1'b1 : bursts_q - 1'b1;
      end
      if (take_ready) begin
        take_pos_q <= take_pos_q + 1'b1;
      end
      if (take_any) begin
        disp_pos_q <= take_pos_q;
      end
      if (desc_valid_i) begin
        proc_pos_q <= proc_pos_q + 1'b1;
      end
      if (complete) begin
        done_pos_q <= done_pos_q + 1'b1;
        done_idx_q <= done_idx_next;
      end else if (regs_ring_clear_i) begin
        done_idx_q <= '0;
      end
    end
  end

  assign ring_fetch_idx_o = fetch_idx_q;
  assign ring_done_idx_o  = done_idx_q;
  assign ring_done_adv_o  = complete;

  logic [JOBS-1:0] job_valid;
  logic [JOBS-1:0] job_claimed;

  always_comb begin
    for (int unsigned idx = 0; idx < JOBS; idx++) begin
      job_valid[idx]   = job_q[idx].valid;
      job_claimed[idx] = job_q[idx].claimed;
    end
  end

  assign ring_running_o = job_valid != '0;

  // a failed fetch is logged once per burst, at its last beat and with its first slot
  logic burst_open_q;
  logic burst_err_q;
  logic [RING_IDX_W-1:0] burst_slot_q;
  logic [RING_IDX_W-1:0] burst_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
      burst_err_q  <= 1'b0;
      burst_slot_q <= '0;
    end else if (desc_valid_i) begin
      burst_open_q <= !desc_last_i;
      burst_err_q  <= !desc_last_i && (burst_err_q || desc_err_i);
      if (!burst_open_q) begin
        burst_slot_q <= job_q[proc_idx].slot;
      end
    end
  end

  assign burst_slot = burst_open_q ? burst_slot_q : job_q[proc_idx].slot;

  // error log events
  always_comb begin
    log_fetch_valid_o = desc_valid_i && desc_last_i && (burst_err_q || desc_err_i);
    log_fetch_o = '0;
    log_fetch_o.code = ERR_AXI_READ;
    log_fetch_o.ring = RING_HI;
    log_fetch_o.channel = ERR_CHANNEL_READ;
    log_fetch_o.axi_id = AXI_ID_W'(RD_DESC);
    log_fetch_o.addr = regs_ring_base_i + (AXI_ADDR_W'(burst_slot) << SLOT_BYTES_W);

    log_desc_valid_o = verdict_valid && !verdict_ok;
    log_desc_o = '0;
    log_desc_o.code = ERR_DESCRIPTOR;
    log_desc_o.ring = RING_HI;
    log_desc_o.tag = job_q[verdict_idx].tag;
    log_desc_o.addr = regs_ring_base_i + (AXI_ADDR_W'(job_q[verdict_idx].slot) << SLOT_BYTES_W);

    log_abort_valid_o = abort_drop;
    log_abort_o = '0;
    log_abort_o.code = ERR_ABORT_DROPPED;
    log_abort_o.ring = RING_HI;
    log_abort_o.tag = abort_drop_tag;

    log_rec_valid_o = rec_resp_valid_i && rec_resp_err_i;
    log_rec_o = '0;
    log_rec_o.code = ERR_RECORD_WRITE;
    log_rec_o.ring = RING_HI;
    log_rec_o.channel = ERR_CHANNEL_WRITE;
    log_rec_o.tag = done_job.tag;
    log_rec_o.axi_id = AXI_ID_W'(WR_REC);
    log_rec_o.addr = rec_addr_o;

    log_late_valid_o = rec_resp_valid_i && late;
    log_late_o = '0;
    log_late_o.code = ERR_LATE_COMPLETION;
    log_late_o.ring = RING_HI;
    log_late_o.tag = done_job.tag;
    log_late_o.addr = rec_addr_o;
  end

endmodule
