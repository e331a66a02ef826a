localparam int unsigned OPEN_W = dlp_pkg::CB_W + 1;
localparam logic [2:0] DS_IDLE = 3'd0;
localparam logic [2:0] DS_DISPATCH = 3'd3;
localparam logic [2:0] DS_OFFER = 3'd4;
localparam logic [2:0] DS_LOAD = 3'd5;

for (genvar ring = 0; ring < 2; ring++) begin : g_m157
  localparam int unsigned RING_JOBS = (ring == dlp_pkg::PRIO_HI) ? dlp_pkg::JOBS_HI
      : dlp_pkg::JOBS_LO;
  localparam int unsigned RING_JOB_W = $clog2(RING_JOBS);

  // code blocks handed out and not yet done, and the record in flight, counted at the ports
  logic [RING_JOBS-1:0][OPEN_W-1:0] open_cb_q = '0;
  logic [RING_JOBS-1:0] open_cb_seen_q = '0;
  logic [RING_JOBS-1:0] wr_idle_seen_q = '1;
  logic rec_open_q = 1'b0;
  logic task_fire;

  assign task_fire = gold.g_ring[ring].u_ring.task_valid_o && gold.g_ring[ring].u_ring.task_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_cb_q <= '0;
      open_cb_seen_q <= '0;
      wr_idle_seen_q <= '1;
      rec_open_q <= 1'b0;
    end else begin
      for (int unsigned job = 0; job < RING_JOBS; job++) begin
        open_cb_q[job] <= open_cb_q[job]
            + OPEN_W'(task_fire && gold.g_ring[ring].u_ring.task_o.job == dlp_pkg::JOB_IDX_W'(job))
            - OPEN_W'(gold.g_ring[ring].u_ring.cb_done_valid_i
                      && gold.g_ring[ring].u_ring.cb_done_i.job == dlp_pkg::JOB_IDX_W'(job));
        open_cb_seen_q[job] <= open_cb_q[job] != '0;
        wr_idle_seen_q[job] <= gold.g_ring[ring].u_ring.wr_idle_i[job];
      end
      if (gold.g_ring[ring].u_ring.rec_grant_i) begin
        rec_open_q <= 1'b1;
      end else if (gold.g_ring[ring].u_ring.rec_resp_valid_i) begin
        rec_open_q <= 1'b0;
      end
    end
  end

  // The core completes only code blocks that the ring handed out, with their job index.
  // dlp_axi counts a data write from its AW issue to the cycle after its response and reports
  // an error in the response's cycle. A job's write idle falls only while it has code blocks out
  // or in the cycle after its last completion, which dlp_out gives for its own writes and
  // dlp_harq for the write-back, whose job it holds busy from the write-back start. The record
  // arbiter grants only a request, a record response follows its grant, and descriptors arrive
  // only for fetches already granted.
  always_comb begin
    if (rst_ni) begin
      if (gold.g_ring[ring].u_ring.cb_done_valid_i) begin
        assume (int'(gold.g_ring[ring].u_ring.cb_done_i.job) < RING_JOBS);
        assume (open_cb_q[gold.g_ring[ring].u_ring.cb_done_i.job[RING_JOB_W-1:0]] != '0);
      end
      for (int unsigned job = 0; job < RING_JOBS; job++) begin
        if (gold.g_ring[ring].u_ring.wr_err_i && !gold.g_ring[ring].u_ring.wr_err_enc_i
            && gold.g_ring[ring].u_ring.wr_err_job_i == dlp_pkg::JOB_IDX_W'(job)) begin
          assume (!gold.g_ring[ring].u_ring.wr_idle_i[job]);
        end
        if (!gold.g_ring[ring].u_ring.wr_idle_i[job]) begin
          assume (!wr_idle_seen_q[job] || open_cb_seen_q[job] || open_cb_q[job] != '0);
        end
      end
      if (gold.g_ring[ring].u_ring.rec_grant_i) begin
        assume (gold.g_ring[ring].u_ring.rec_req_o);
      end
      if (gold.g_ring[ring].u_ring.rec_resp_valid_i) begin
        assume (rec_open_q);
      end
      if (gold.g_ring[ring].u_ring.desc_valid_i) begin
        assume (gold.g_ring[ring].u_ring.proc_pos_q != gold.g_ring[ring].u_ring.fetch_pos_q);
      end
    end
  end

  // ring positions in order, and the table entries between them
  logic [15:0] fetch_span;
  logic [15:0] proc_span;
  logic [15:0] take_span;
  logic [15:0] disp_span;

  assign fetch_span = gold.g_ring[ring].u_ring.fetch_pos_q - gold.g_ring[ring].u_ring.done_pos_q;
  assign proc_span = gold.g_ring[ring].u_ring.proc_pos_q - gold.g_ring[ring].u_ring.done_pos_q;
  assign take_span = gold.g_ring[ring].u_ring.take_pos_q - gold.g_ring[ring].u_ring.done_pos_q;
  assign disp_span = gold.g_ring[ring].u_ring.disp_pos_q - gold.g_ring[ring].u_ring.done_pos_q;

  always_comb begin
    assert (fetch_span <= 16'(RING_JOBS));
    assert (proc_span <= fetch_span);
    assert (take_span <= proc_span);
    for (int unsigned job = 0; job < RING_JOBS; job++) begin
      dlp_pkg::dlp_desc_t stored;
      logic [RING_JOB_W-1:0] entry_age;
      logic [15:0] age;
      entry_age = RING_JOB_W'(job) - gold.g_ring[ring].u_ring.done_idx;
      age = 16'(entry_age);
      assert (gold.g_ring[ring].u_ring.job_q[job].valid == (age < fetch_span));
      if (gold.g_ring[ring].u_ring.job_q[job].valid) begin
        assert (gold.g_ring[ring].u_ring.job_q[job].arrived == (age < proc_span));
        if (!gold.g_ring[ring].u_ring.job_q[job].arrived) begin
          assert (!gold.g_ring[ring].u_ring.job_q[job].fetch_err);
          assert (!gold.g_ring[ring].u_ring.job_q[job].dispatched);
        end else if (!gold.g_ring[ring].u_ring.job_q[job].fetch_err) begin
          stored = gold.g_ring[ring].u_ring.u_desc_ram.gen_model.mem_q[job];
          assert (gold.g_ring[ring].u_ring.job_q[job].encode
                  == (stored.opcode == dlp_pkg::OP_ENCODE));
        end
        if (age >= take_span) begin
          assert (!gold.g_ring[ring].u_ring.job_q[job].started);
          assert (!gold.g_ring[ring].u_ring.job_q[job].rec_issued);
          assert (!gold.g_ring[ring].u_ring.job_q[job].dispatched
                  || gold.g_ring[ring].u_ring.job_q[job].fetch_err);
        end
        if (gold.g_ring[ring].u_ring.job_q[job].rec_issued) begin
          assert (RING_JOB_W'(job) == gold.g_ring[ring].u_ring.done_idx);
          assert (gold.g_ring[ring].u_ring.job_q[job].dispatched);
        end
      end
    end
    assert (rec_open_q
            == (gold.g_ring[ring].u_ring.done_job.valid
                && gold.g_ring[ring].u_ring.done_job.rec_issued));
  end

  // the job in hand
  logic [2:0] state;
  dlp_pkg::dlp_desc_t stored_desc;
  logic disp_started;
  logic disp_encode;

  assign state = gold.g_ring[ring].u_ring.u_disp.state_q;
  assign stored_desc = gold.g_ring[ring].u_ring.stored_desc;
  assign disp_started = gold.g_ring[ring].u_ring.job_q[gold.g_ring[ring].u_ring.disp_idx].started;
  assign disp_encode = gold.g_ring[ring].u_ring.job_q[gold.g_ring[ring].u_ring.disp_idx].encode;

  always_comb begin
    assert (state <= DS_LOAD);
    assert (gold.g_ring[ring].u_ring.u_disp.enc_valid_q == (state == DS_OFFER));
    if (state != DS_IDLE) begin
      assert (gold.g_ring[ring].u_ring.take_pos_q == gold.g_ring[ring].u_ring.disp_pos_q + 16'd1);
      assert (disp_span < proc_span);
      assert (!gold.g_ring[ring].u_ring.job_q[gold.g_ring[ring].u_ring.disp_idx].dispatched);
      assert (!gold.g_ring[ring].u_ring.job_q[gold.g_ring[ring].u_ring.disp_idx].fetch_err);
      assert (disp_started == (state == DS_DISPATCH || state == DS_OFFER));
    end
    if (state == DS_LOAD) begin
      assert (disp_encode == (stored_desc.opcode == dlp_pkg::OP_ENCODE));
    end else if (state != DS_IDLE) begin
      assert (disp_encode == gold.g_ring[ring].u_ring.u_disp.op_encode);
    end
    if (state == DS_DISPATCH) begin
      assert (!disp_encode);
      assert (gold.g_ring[ring].u_ring.u_disp.task_job_q
              == dlp_pkg::JOB_IDX_W'(gold.g_ring[ring].u_ring.disp_idx));
    end
    if (gold.g_ring[ring].u_ring.u_disp.task_valid_q) begin
      assert (state == DS_DISPATCH);
      assert (gold.g_ring[ring].u_ring.u_disp.task_q.job
              == gold.g_ring[ring].u_ring.u_disp.task_job_q);
    end
  end

  // A decode's code blocks out are its issued minus its finished ones, and its write count
  // rises only while it has code blocks out, so a job that has not started has neither.
  always_comb begin
    for (int unsigned job = 0; job < RING_JOBS; job++) begin
      logic live;
      live = gold.g_ring[ring].u_ring.job_q[job].valid
          && gold.g_ring[ring].u_ring.job_q[job].started
          && !gold.g_ring[ring].u_ring.job_q[job].encode;
      assert (open_cb_q[job] == gold.g_ring[ring].u_ring.job_q[job].issued
              - gold.g_ring[ring].u_ring.job_q[job].finished);
      if (gold.g_ring[ring].u_ring.job_q[job].valid && !live) begin
        assert (gold.g_ring[ring].u_ring.job_q[job].issued == '0);
        assert (gold.g_ring[ring].u_ring.job_q[job].finished == '0);
      end
      if (open_cb_q[job] != '0 || open_cb_seen_q[job] || !wr_idle_seen_q[job]) begin
        assert (live && !gold.g_ring[ring].u_ring.job_q[job].rec_issued);
      end
    end
  end
end
