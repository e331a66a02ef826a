// command lengths of the normal ring's bursts, in grant order, at the record slots of the stage
logic [31:0][2:0] llr_len_q;
logic [31:0][2:0] harq_len_q;

always_ff @(posedge clk_i) begin
  if (gold.u_stage.rec_push[1]) begin
    llr_len_q[gold.u_stage.g_rec[1].rec_wr_q] <= gold.u_stage.grant_len_q[1];
  end
  if (gold.u_stage.rec_push[0]) begin
    harq_len_q[gold.u_stage.g_rec[0].rec_wr_q] <= gold.u_stage.grant_len_q[0];
  end
end

// The read port shows a client a beat only within a burst granted to it, and ends each burst
// after its command's length. dlp_axi_rd fills a client's slots only from its own ARs and sets
// the last flag of a beat where its count reaches the length of the slot's command.
always_comb begin
  if (rst_ni && gold.u_stage.in_valid_i[1]) begin
    assume (gold.u_stage.g_rec[1].rec_cnt_q != '0);
    assume (gold.u_stage.in_beat_i[1].last
            == (gold.u_stage.beat_q[1] == llr_len_q[gold.u_stage.g_rec[1].rec_rd_q]));
  end
  if (rst_ni && gold.u_stage.in_valid_i[0]) begin
    assume (gold.u_stage.g_rec[0].rec_cnt_q != '0);
    assume (gold.u_stage.in_beat_i[0].last
            == (gold.u_stage.beat_q[0] == harq_len_q[gold.u_stage.g_rec[0].rec_rd_q]));
  end
end

// The job queue sends no normal-ring task with E = 0, which dlp_jobq_check refuses, and no
// combining one with Ncb = 0, which dlp_jobq_setup replaces by N. dlp_jobq_check also refuses
// Ncb above N, whose largest value 66 x 384 keeps the HARQ row count within its field.
localparam int unsigned NCB_LIMIT = (dlp_pkg::COLS_MAX - 2) * dlp_pkg::LANES;

function automatic logic ncb_fits(input dlp_pkg::dlp_cb_task_t cb);
  return !cb.harq_combine || ((cb.ncb != '0) && (32'(cb.ncb) <= NCB_LIMIT));
endfunction

always_comb begin
  if (rst_ni && gold.jobq_rrec_task_valid_i[0]) begin
    assume (gold.jobq_rrec_task_i[0].e != '0);
    assume (ncb_fits(gold.jobq_rrec_task_i[0]));
  end
end

// tasks held by the normal ring keep the fields the job queue sends
always_comb begin
  if (rst_ni) begin
    for (int k = 0; k < 2; k++) begin
      if (k < int'(gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q)) begin
        assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[k].e != '0);
        assert (ncb_fits(gold.u_rrec.g_prio[0].u_ctx.pend_q[k]));
      end
    end
    if (gold.u_rrec.g_prio[0].u_ctx.phase_q != 2'd0) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.task_q.e != '0);
      assert (ncb_fits(gold.u_rrec.g_prio[0].u_ctx.task_q));
    end
    if (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q != 3'd0) begin
      assert (gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q != '0);
    end
    if (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q == 3'd1) begin
      assert (gold.u_rrec.g_prio[0].g_ahead.u_issue.rows_q != '0);
    end
  end
end

// a burst never runs past its length
always_comb begin
  if (rst_ni && gold.u_stage.g_rec[1].rec_cnt_q == '0) begin
    assert (gold.u_stage.beat_q[1] == '0);
  end
  if (rst_ni && gold.u_stage.g_rec[0].rec_cnt_q == '0) begin
    assert (gold.u_stage.beat_q[0] == '0);
  end
  if (rst_ni && gold.u_stage.g_rec[1].rec_cnt_q != '0) begin
    assert (gold.u_stage.beat_q[1] <= llr_len_q[gold.u_stage.g_rec[1].rec_rd_q]);
  end
  if (rst_ni && gold.u_stage.g_rec[0].rec_cnt_q != '0) begin
    assert (gold.u_stage.beat_q[0] <= harq_len_q[gold.u_stage.g_rec[0].rec_rd_q]);
  end
end

// code blocks taken and not yet started in the soft buffer
always_comb begin
  if (rst_ni) begin
    assert (2'(gold.u_stage.stream_id_q - gold.u_stage.run_id_q)
            == 2'(gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q));
  end
end

// once the youngest code block has left its load phase, its reads are all loaded
always_comb begin
  if (rst_ni && (gold.u_stage.stream_id_q == gold.u_stage.run_id_q) && !gold.u_stage.loading_i)
      begin
    assert (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q inside {3'd0, 3'd4});
    assert (gold.u_rrec.g_prio[0].u_fetch.u_rdgen.beats_left_q == '0);
    assert (gold.u_harq.g_prio[0].u_rdgen.beats_left_q == '0);
    assert (gold.u_stage.shadow_cnt_q == '0);
  end
end

// issue and context states of the normal ring
always_comb begin
  if (rst_ni) begin
    assert (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q <= 3'd4);
    if (gold.u_rrec.g_prio[0].u_ctx.clear_q) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1);
      assert (!gold.u_rrec.g_prio[0].u_ctx.fetch_started_q);
      assert (!gold.u_rrec.g_prio[0].u_ctx.run_q);
    end
    if ((gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) && !gold.u_rrec.g_prio[0].u_ctx.clear_q) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.fetch_started_q);
    end
    if (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q != 3'd4) begin
      assert (gold.u_rrec.g_prio[0].u_fetch.u_rdgen.beats_left_q == '0);
      assert (!gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.head_valid_q);
      assert (!gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.spare_valid_q);
    end
    if (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q != 3'd2) begin
      assert (gold.u_harq.g_prio[0].u_rdgen.beats_left_q == '0);
      assert (!gold.u_harq.g_prio[0].u_rdgen.u_queue.head_valid_q);
      assert (!gold.u_harq.g_prio[0].u_rdgen.u_queue.spare_valid_q);
    end
  end
end

// beats of the normal ring's code blocks, from issue to the fetch
logic [1:0] block_id;
logic same_block;
logic [31:0] llr_queued;
logic [31:0] harq_queued;
logic [31:0] llr_to_issue;
logic [31:0] harq_to_issue;
logic [31:0] llr_direct_q = '0;
logic [31:0] harq_direct_q = '0;

function automatic logic [31:0] llr_beats(input logic [dlp_pkg::AXI_ADDR_W-1:0] addr,
                                          input logic [dlp_pkg::E_W-1:0] e);
  return 32'(((dlp_pkg::E_W + 1)'(addr[5:0]) + (dlp_pkg::E_W + 1)'(e) + (dlp_pkg::E_W + 1)'(63)) >> 6);
endfunction

function automatic logic [31:0] harq_beats(input dlp_pkg::dlp_cb_task_t cb);
  return cb.harq_combine ? 32'(((dlp_pkg::NCB_W + 1)'(cb.ncb) + (dlp_pkg::NCB_W + 1)'(63)) >> 6) : '0;
endfunction

assign block_id = gold.u_stage.run_id_q;
assign same_block = gold.u_stage.stream_id_q == block_id;
assign llr_queued = 32'(gold.u_rrec.g_prio[0].u_fetch.u_rdgen.beats_left_q)
    + (gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.head_valid_q
       ? 32'(gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.head_q.len) + 1 : 0)
    + (gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.spare_valid_q
       ? 32'(gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.spare_q.len) + 1 : 0);
assign harq_queued = 32'(gold.u_harq.g_prio[0].u_rdgen.beats_left_q)
    + (gold.u_harq.g_prio[0].u_rdgen.u_queue.head_valid_q
       ? 32'(gold.u_harq.g_prio[0].u_rdgen.u_queue.head_q.len) + 1 : 0)
    + (gold.u_harq.g_prio[0].u_rdgen.u_queue.spare_valid_q
       ? 32'(gold.u_harq.g_prio[0].u_rdgen.u_queue.spare_q.len) + 1 : 0);

// what the issue of the youngest code block has still to load
always_comb begin
  unique case (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q)
    3'd1: begin
      llr_to_issue = llr_beats(gold.u_rrec.g_prio[0].g_ahead.u_issue.llr_addr_q,
                               gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q);
      harq_to_issue = 32'(gold.u_rrec.g_prio[0].g_ahead.u_issue.rows_q);
    end
    3'd2: begin
      llr_to_issue = llr_beats(gold.u_rrec.g_prio[0].g_ahead.u_issue.llr_addr_q,
                               gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q);
      harq_to_issue = harq_queued;
    end
    3'd3: begin
      llr_to_issue = llr_beats(gold.u_rrec.g_prio[0].g_ahead.u_issue.llr_addr_q,
                               gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q);
      harq_to_issue = '0;
    end
    3'd4: begin
      llr_to_issue  = llr_queued;
      harq_to_issue = '0;
    end
    default: begin
      llr_to_issue  = '0;
      harq_to_issue = '0;
    end
  endcase
end

// beats of bursts granted while the code block runs, not yet handed over
always_ff @(posedge clk_i) begin
  if (!rst_ni) begin
    llr_direct_q  <= '0;
    harq_direct_q <= '0;
  end else begin
    llr_direct_q <= llr_direct_q
        + ((gold.u_stage.grant_i[1] && !gold.u_stage.shadow_q[1][0])
           ? 32'(gold.u_stage.grant_len_i[1]) + 1 : 0)
        - 32'(gold.u_stage.in_valid_i[1] && gold.u_stage.in_ready_o[1]
              && !gold.u_stage.rec_head[1].staged);
    harq_direct_q <= harq_direct_q
        + ((gold.u_stage.grant_i[0] && !gold.u_stage.shadow_q[0][0])
           ? 32'(gold.u_stage.grant_len_i[0]) + 1 : 0)
        - 32'(gold.u_stage.in_valid_i[0] && gold.u_stage.in_ready_o[0]
              && !gold.u_stage.rec_head[0].staged);
  end
end

// the youngest task is the one the issue holds
always_comb begin
  if (rst_ni) begin
    if (gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q == 2'd2) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[1].e == gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q);
      assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[1].llr_addr[5:0]
              == gold.u_rrec.g_prio[0].g_ahead.u_issue.llr_addr_q[5:0]);
      assert (harq_beats(
          gold.u_rrec.g_prio[0].u_ctx.pend_q[1]
      ) == 32'(gold.u_rrec.g_prio[0].g_ahead.u_issue.rows_q) ||
          !gold.u_rrec.g_prio[0].u_ctx.pend_q[1].harq_combine);
    end else if (gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q == 2'd1) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[0].e == gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q);
      assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[0].llr_addr[5:0]
              == gold.u_rrec.g_prio[0].g_ahead.u_issue.llr_addr_q[5:0]);
      assert (harq_beats(
          gold.u_rrec.g_prio[0].u_ctx.pend_q[0]
      ) == 32'(gold.u_rrec.g_prio[0].g_ahead.u_issue.rows_q) ||
          !gold.u_rrec.g_prio[0].u_ctx.pend_q[0].harq_combine);
    end else if (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.task_q.e == gold.u_rrec.g_prio[0].g_ahead.u_issue.e_q);
      assert (gold.u_rrec.g_prio[0].u_ctx.task_q.llr_addr[5:0]
              == gold.u_rrec.g_prio[0].g_ahead.u_issue.llr_addr_q[5:0]);
      assert (harq_beats(
          gold.u_rrec.g_prio[0].u_ctx.task_q
      ) == 32'(gold.u_rrec.g_prio[0].g_ahead.u_issue.rows_q) ||
          !gold.u_rrec.g_prio[0].u_ctx.task_q.harq_combine);
    end
    assert (gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q <= 2'd2);
  end
end

// staged beats of each code block, with a burst granted in the last cycle and not yet counted
logic [3:0][1:0][31:0] staged_beats;

always_comb begin
  for (int id = 0; id < 4; id++) begin
    for (int kind = 0; kind < 2; kind++) begin
      staged_beats[id][kind] = 32'(gold.u_stage.staged_cnt_q[id][kind])
          + ((gold.u_stage.grant_staged_q[kind] && (gold.u_stage.grant_id_q == 2'(id)))
             ? 32'(gold.u_stage.grant_len_q[kind]) + 1 : 0);
    end
  end
end

// every beat of a code block is still to issue, on its way or taken by the fetch
always_comb begin
  if (rst_ni) begin
    if (gold.u_rrec.g_prio[0].u_ctx.clear_q) begin
      assert (llr_direct_q == 0);
      assert (harq_direct_q == 0);
      assert (staged_beats[block_id][1] + (same_block ? llr_to_issue : 0)
              == llr_beats(
          gold.u_rrec.g_prio[0].u_ctx.task_q.llr_addr, gold.u_rrec.g_prio[0].u_ctx.task_q.e
      ));
      assert (staged_beats[block_id][0] + (same_block ? harq_to_issue : 0)
              == 32'(gold.u_rrec.g_prio[0].u_ctx.base_left_q));
      assert (32'(gold.u_rrec.g_prio[0].u_ctx.base_left_q) == harq_beats(
          gold.u_rrec.g_prio[0].u_ctx.task_q
      ));
    end else if (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) begin
      assert (32'(gold.u_rrec.g_prio[0].u_fetch.raw_left_q)
              == staged_beats[block_id][1] + llr_direct_q
                 + (same_block ? llr_to_issue : 0));
      assert (32'(gold.u_rrec.g_prio[0].u_ctx.base_left_q)
              == staged_beats[block_id][0] + harq_direct_q
                 + (same_block ? harq_to_issue : 0));
    end else begin
      assert (llr_direct_q == 0);
      assert (harq_direct_q == 0);
      assert (staged_beats[block_id] == '0);
    end
    for (int k = 0; k < 2; k++) begin
      if (k < int'(gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q)) begin
        assert (staged_beats[2'(block_id + 2'(k) + 1)][1]
                + ((gold.u_stage.stream_id_q == 2'(block_id + 2'(k) + 1)) ? llr_to_issue : 0)
                == llr_beats(
            gold.u_rrec.g_prio[0].u_ctx.pend_q[k].llr_addr, gold.u_rrec.g_prio[0].u_ctx.pend_q[k].e
        ));
        assert (staged_beats[2'(block_id + 2'(k) + 1)][0]
                + ((gold.u_stage.stream_id_q == 2'(block_id + 2'(k) + 1)) ? harq_to_issue : 0)
                == harq_beats(
            gold.u_rrec.g_prio[0].u_ctx.pend_q[k]
        ));
      end else begin
        assert (staged_beats[2'(block_id+2'(k)+1)] == '0);
      end
    end
    assert (staged_beats[2'(block_id + 2'd3)] == '0
            || gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q == 2'd3);
  end
end

// the fetch has read every LLR of the code block once its last beat is out
always_comb begin
  if (rst_ni && (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) && gold.u_rrec.g_prio[0].u_ctx.run_q
      && (gold.u_rrec.g_prio[0].u_fetch.out_left_q == '0)) begin
    assert (gold.u_rrec.g_prio[0].u_fetch.raw_left_q == '0);
  end
end

// the last beat of a normal-ring code block, from the fetch to the load end
logic [3:0] last_in_flight;

assign last_in_flight[0] = (gold.u_rrec.u_ctb.state_q[0] == 2'd2)
    && !gold.u_rrec.u_ctb.block_q[0].prio && gold.u_rrec.u_ctb.block_q[0].last;
assign last_in_flight[1] = (gold.u_rrec.u_ctb.state_q[1] == 2'd2)
    && !gold.u_rrec.u_ctb.block_q[1].prio && gold.u_rrec.u_ctb.block_q[1].last;
assign last_in_flight[2] = gold.u_rrec.u_ctb.out_valid_o && !gold.u_rrec.u_ctb.out_prio_o
    && gold.u_rrec.u_ctb.out_last_o;
assign last_in_flight[3] = (gold.u_rrec.u_seg.seg_valid_o && !gold.u_rrec.u_seg.seg_prio_o
    && gold.u_rrec.u_seg.seg_last_o)
    || (gold.u_rrec.u_acc.s1_valid_q && !gold.u_rrec.u_acc.s1_prio_q && gold.u_rrec.u_acc.s1_last_q)
    || gold.u_rrec.u_acc.acc_done_o[0];

always_comb begin
  if (rst_ni) begin
    assert ($countones(last_in_flight) <= 1);
    assert (32'(gold.u_rrec.u_seg.seg_valid_o && !gold.u_rrec.u_seg.seg_prio_o
                && gold.u_rrec.u_seg.seg_last_o)
            + 32'(gold.u_rrec.u_acc.s1_valid_q && !gold.u_rrec.u_acc.s1_prio_q
                  && gold.u_rrec.u_acc.s1_last_q)
            + 32'(gold.u_rrec.u_acc.acc_done_o[0]) <= 1);
    if (last_in_flight != '0) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1);
      assert (gold.u_rrec.g_prio[0].u_ctx.run_q);
      assert (gold.u_rrec.g_prio[0].u_fetch.out_left_q == '0);
    end
    if ((gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) && gold.u_rrec.g_prio[0].u_ctx.run_q
        && (gold.u_rrec.g_prio[0].u_fetch.out_left_q == '0)) begin
      assert (last_in_flight != '0);
    end
  end
end

// beats of the direct bursts recorded in the stage or granted in the last cycle
logic [31:0] llr_direct_sum;
logic [31:0] harq_direct_sum;

always_comb begin
  llr_direct_sum = (gold.u_stage.grant_q[1] && !gold.u_stage.grant_staged_q[1])
      ? 32'(gold.u_stage.grant_len_q[1]) + 1 : 0;
  harq_direct_sum = (gold.u_stage.grant_q[0] && !gold.u_stage.grant_staged_q[0])
      ? 32'(gold.u_stage.grant_len_q[0]) + 1 : 0;
  for (int slot = 0; slot < 32; slot++) begin
    if (32'(5'(5'(slot) - gold.u_stage.g_rec[1].rec_rd_q)) < 32'(gold.u_stage.g_rec[1].rec_cnt_q)
        && !gold.u_stage.g_rec[1].rec_q[slot].staged) begin
      llr_direct_sum = llr_direct_sum + 32'(llr_len_q[slot]) + 1;
    end
    if (32'(5'(5'(slot) - gold.u_stage.g_rec[0].rec_rd_q)) < 32'(gold.u_stage.g_rec[0].rec_cnt_q)
        && !gold.u_stage.g_rec[0].rec_q[slot].staged) begin
      harq_direct_sum = harq_direct_sum + 32'(harq_len_q[slot]) + 1;
    end
  end
  if (gold.u_stage.g_rec[1].rec_cnt_q != '0 && !gold.u_stage.rec_head[1].staged) begin
    llr_direct_sum = llr_direct_sum - 32'(gold.u_stage.beat_q[1]);
  end
  if (gold.u_stage.g_rec[0].rec_cnt_q != '0 && !gold.u_stage.rec_head[0].staged) begin
    harq_direct_sum = harq_direct_sum - 32'(gold.u_stage.beat_q[0]);
  end
end

always_comb begin
  if (rst_ni) begin
    assert (llr_direct_q == llr_direct_sum);
    assert (harq_direct_q == harq_direct_sum);
    assert (gold.u_stage.g_rec[1].rec_cnt_q <= 6'd32);
    assert (gold.u_stage.g_rec[0].rec_cnt_q <= 6'd32);
    assert (5'(gold.u_stage.g_rec[1].rec_wr_q - gold.u_stage.g_rec[1].rec_rd_q)
            == 5'(gold.u_stage.g_rec[1].rec_cnt_q));
    assert (5'(gold.u_stage.g_rec[0].rec_wr_q - gold.u_stage.g_rec[0].rec_rd_q)
            == 5'(gold.u_stage.g_rec[0].rec_cnt_q));
  end
end

// a command loaded and not yet recorded holds a record slot
always_comb begin
  if (rst_ni) begin
    assert (32'(gold.u_stage.shadow_cnt_q[1])
            == 32'(gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.head_valid_q)
               + 32'(gold.u_rrec.g_prio[0].u_fetch.u_rdgen.u_queue.spare_valid_q));
    assert (32'(gold.u_stage.shadow_cnt_q[0])
            == 32'(gold.u_harq.g_prio[0].u_rdgen.u_queue.head_valid_q)
               + 32'(gold.u_harq.g_prio[0].u_rdgen.u_queue.spare_valid_q));
    assert (32'(gold.u_stage.g_rec[1].rec_cnt_q) + 32'(gold.u_stage.shadow_cnt_q[1])
            + 32'(gold.u_stage.grant_q[1]) <= 32);
    assert (32'(gold.u_stage.g_rec[0].rec_cnt_q) + 32'(gold.u_stage.shadow_cnt_q[0])
            + 32'(gold.u_stage.grant_q[0]) <= 32);
    assert (!(gold.u_stage.grant_q[0] && gold.u_stage.grant_q[1]));
    assert ((gold.u_stage.grant_staged_q & ~gold.u_stage.grant_q) == '0);
  end
end

// a command waits as a direct one only while its code block runs
always_comb begin
  if (rst_ni && !gold.u_stage.running) begin
    for (int kind = 0; kind < 2; kind++) begin
      if (gold.u_stage.shadow_cnt_q[kind] != '0) begin
        assert (gold.u_stage.shadow_q[kind][0]);
      end
      if (gold.u_stage.shadow_cnt_q[kind] == 2'd2) begin
        assert (gold.u_stage.shadow_q[kind][1]);
      end
    end
  end
end

// the fetch takes one raw beat ahead of each beat it sends
always_comb begin
  if (rst_ni && (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) && !gold.u_rrec.g_prio[0].u_ctx.clear_q)
      begin
    assert (gold.u_rrec.g_prio[0].u_fetch.offset_q == gold.u_rrec.g_prio[0].u_ctx.task_q.llr_addr[5:0]);
    assert (32'(gold.u_rrec.g_prio[0].u_fetch.raw_left_q)
            + 32'(gold.u_rrec.g_prio[0].u_fetch.have_prev_q)
            + 32'(((dlp_pkg::E_W + 1)'(gold.u_rrec.g_prio[0].u_ctx.task_q.e) + (dlp_pkg::E_W + 1)'(63)) >> 6)
            == 32'(gold.u_rrec.g_prio[0].u_fetch.out_left_q)
               + llr_beats(
        gold.u_rrec.g_prio[0].u_ctx.task_q.llr_addr, gold.u_rrec.g_prio[0].u_ctx.task_q.e
    ));
    if (!gold.u_rrec.g_prio[0].u_ctx.run_q) begin
      assert (32'(gold.u_rrec.g_prio[0].u_fetch.raw_left_q) == llr_beats(
          gold.u_rrec.g_prio[0].u_ctx.task_q.llr_addr, gold.u_rrec.g_prio[0].u_ctx.task_q.e
      ));
      assert (!gold.u_rrec.g_prio[0].u_fetch.have_prev_q);
    end
  end
end

// the code block runs only once its base rows are in
always_comb begin
  if (rst_ni && (gold.u_rrec.g_prio[0].u_ctx.phase_q == 2'd1) && gold.u_rrec.g_prio[0].u_ctx.run_q)
      begin
    assert (gold.u_rrec.g_prio[0].u_ctx.base_left_q == '0);
  end
end

// base reads are issued only for a task that combines
always_comb begin
  if (rst_ni && (gold.u_rrec.g_prio[0].g_ahead.u_issue.state_q inside {3'd1, 3'd2})) begin
    if (gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q == 2'd2) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[1].harq_combine);
    end else if (gold.u_rrec.g_prio[0].u_ctx.pend_cnt_q == 2'd1) begin
      assert (gold.u_rrec.g_prio[0].u_ctx.pend_q[0].harq_combine);
    end else begin
      assert (gold.u_rrec.g_prio[0].u_ctx.task_q.harq_combine);
    end
  end
end

// the fetch is idle outside the load phase
always_comb begin
  if (rst_ni && (gold.u_rrec.g_prio[0].u_ctx.phase_q != 2'd1)) begin
    assert (!gold.u_rrec.g_prio[0].u_ctx.run_q);
    assert (gold.u_rrec.g_prio[0].u_fetch.out_left_q == '0);
    assert (gold.u_rrec.g_prio[0].u_fetch.raw_left_q == '0);
  end
end

// staged beats of all code blocks fill the allocated part of the staging buffer, and commands
// loaded ahead and not yet allocated hold a reservation
always_comb begin
  logic [31:0] staged_sum;
  logic [31:0] shadow_staged;
  staged_sum = '0;
  shadow_staged = '0;
  for (int id = 0; id < 4; id++) begin
    staged_sum = staged_sum + 32'(gold.u_stage.staged_cnt_q[id][0])
        + 32'(gold.u_stage.staged_cnt_q[id][1]);
  end
  for (int kind = 0; kind < 2; kind++) begin
    shadow_staged = shadow_staged + 32'(gold.u_stage.grant_staged_q[kind]);
    if (gold.u_stage.shadow_cnt_q[kind] != '0) begin
      shadow_staged = shadow_staged + 32'(gold.u_stage.shadow_q[kind][0]);
    end
    if (gold.u_stage.shadow_cnt_q[kind] == 2'd2) begin
      shadow_staged = shadow_staged + 32'(gold.u_stage.shadow_q[kind][1]);
    end
  end
  if (rst_ni) begin
    assert (staged_sum == 32'(gold.u_stage.used_q));
    assert (32'(gold.u_stage.pending_q) == shadow_staged);
    assert (32'(gold.u_stage.used_q) + 8 * 32'(gold.u_stage.pending_q) <= 128);
  end
end
