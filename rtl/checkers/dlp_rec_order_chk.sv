module dlp_rec_order_chk
  import dlp_pkg::*;
#(
    localparam int unsigned ROWS_W = $clog2((COLS_MAX - 2) * LANES / FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0]                harq_wr_start_i,
    input logic [1:0][   ROWS_W-1:0] harq_wr_beats_i,
    input logic [1:0][JOB_IDX_W-1:0] harq_wr_job_i,

    input logic        [1:0] harq_axi_wr_cmd_valid_i,
    input logic        [1:0] axi_harq_wr_cmd_ready_i,
    input dlp_wr_cmd_t [1:0] harq_axi_wr_cmd_i,
    input logic        [1:0] axi_harq_wr_resp_valid_i,

    input logic [1:0]                rec_grant_i,
    input logic [1:0][JOB_IDX_W-1:0] rec_job_i
);

  localparam int unsigned BURSTS_DEPTH = 32;
  localparam int unsigned BURSTS_W = $clog2(BURSTS_DEPTH);
  localparam int unsigned COUNT_W = BURSTS_W + 1;
  localparam int unsigned JOBS = 2 ** JOB_IDX_W;

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio
    logic cmd_fire;
    logic [ROWS_W-1:0] beats_left_q;
    logic [JOB_IDX_W-1:0] wb_job_q;
    logic rec_wb_unissued;
    logic [BURSTS_DEPTH-1:0][JOB_IDX_W-1:0] burst_job_q;
    logic [BURSTS_W:0] burst_push_q;
    logic [BURSTS_W:0] burst_pop_q;
    logic [JOB_IDX_W-1:0] resp_job;
    logic [JOBS-1:0][COUNT_W-1:0] open_q;

    assign cmd_fire = harq_axi_wr_cmd_valid_i[prio] && axi_harq_wr_cmd_ready_i[prio];
    assign resp_job = burst_job_q[burst_pop_q[BURSTS_W-1:0]];

    // beats of the current write-back not yet under an issued AW
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_left_q <= '0;
        wb_job_q <= '0;
      end else if (harq_wr_start_i[prio]) begin
        beats_left_q <= harq_wr_beats_i[prio];
        wb_job_q <= harq_wr_job_i[prio];
      end else if (cmd_fire) begin
        beats_left_q <= beats_left_q - ROWS_W'(harq_axi_wr_cmd_i[prio].len) - 1'b1;
      end
    end

    assign rec_wb_unissued = (harq_wr_start_i[prio] && harq_wr_job_i[prio] == rec_job_i[prio])
        || (beats_left_q != '0 && wb_job_q == rec_job_i[prio]);

    // issued bursts per job until their response, which returns in issue order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        burst_push_q <= '0;
        burst_pop_q <= '0;
        open_q <= '0;
      end else begin
        if (cmd_fire) begin
          burst_push_q <= burst_push_q + 1'b1;
        end
        if (axi_harq_wr_resp_valid_i[prio]) begin
          burst_pop_q <= burst_pop_q + 1'b1;
        end
        for (int unsigned job = 0; job < JOBS; job++) begin
          logic issue_hit;
          logic resp_hit;
          issue_hit = cmd_fire && harq_axi_wr_cmd_i[prio].job == JOB_IDX_W'(job);
          resp_hit  = axi_harq_wr_resp_valid_i[prio] && resp_job == JOB_IDX_W'(job);
          if (issue_hit != resp_hit) begin
            open_q[job] <= issue_hit ? open_q[job] + 1'b1 : open_q[job] - 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (cmd_fire) begin
        burst_job_q[burst_push_q[BURSTS_W-1:0]] <= harq_axi_wr_cmd_i[prio].job;
      end
    end

    a_burst_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_fire |-> (burst_push_q - burst_pop_q) != (BURSTS_W + 1)'(BURSTS_DEPTH));

    a_resp_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        axi_harq_wr_resp_valid_i[prio] |-> burst_push_q != burst_pop_q);

    // a job's record waits for every write-back burst of the job to be issued and answered
    a_rec_after_writeback :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_grant_i[prio] |-> !rec_wb_unissued && open_q[rec_job_i[prio]] == '0);
  end

endmodule

bind dlp_top dlp_rec_order_chk u_rec_order_chk (
    .clk_i(clk_i),
    .rst_ni(rst_n),
    .harq_wr_start_i(u_front.rrec_harq_wr_start),
    .harq_wr_beats_i(u_front.rrec_harq_wr_beats),
    .harq_wr_job_i(u_front.rrec_harq_wr_job),
    .harq_axi_wr_cmd_valid_i(harq_axi_wr_cmd_valid),
    .axi_harq_wr_cmd_ready_i(axi_harq_wr_cmd_ready),
    .harq_axi_wr_cmd_i(harq_axi_wr_cmd),
    .axi_harq_wr_resp_valid_i(axi_harq_wr_resp_valid),
    .rec_grant_i(u_jobq.rec_grant),
    .rec_job_i({
      JOB_IDX_W'(u_jobq.g_ring[PRIO_HI].u_ring.done_idx),
      JOB_IDX_W'(u_jobq.g_ring[PRIO_LO].u_ring.done_idx)
    })
);
