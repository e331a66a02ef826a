module dlp_jobq
  import dlp_pkg::*;
#(
    localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS),
    localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // registers
    input  logic           [           1:0][AXI_ADDR_W-1:0] regs_jobq_ring_base_i,
    input  logic           [           1:0][RING_IDX_W-1:0] regs_jobq_ring_size_i,
    input  logic           [           1:0]                 regs_jobq_ring_clear_i,
    input  logic           [           1:0]                 regs_jobq_db_valid_i,
    input  logic           [RING_IDX_W-1:0]                 regs_jobq_db_count_i,
    input  logic           [           1:0]                 regs_jobq_abort_valid_i,
    input  logic           [     TAG_W-1:0]                 regs_jobq_abort_tag_i,
    input  logic           [           1:0][  OFFSET_W-1:0] regs_jobq_oms_offset_i,
    input  logic           [ LATENCY_W-1:0]                 regs_jobq_mem_latency_i,
    output logic           [           1:0][RING_IDX_W-1:0] jobq_regs_fetch_idx_o,
    output logic           [           1:0][RING_IDX_W-1:0] jobq_regs_done_idx_o,
    output logic           [           1:0]                 jobq_regs_done_adv_o,
    output logic           [           1:0]                 jobq_regs_running_o,
    output logic                                            jobq_regs_err_valid_o,
    output dlp_err_entry_t                                  jobq_regs_err_o,
    output logic                                            jobq_regs_err_lost_o,

    // code-block tasks, indexed by priority
    output logic         [1:0] jobq_rrec_task_valid_o,
    input  logic         [1:0] jobq_rrec_task_ready_i,
    output dlp_cb_task_t [1:0] jobq_rrec_task_o,

    // code-block completions
    input  logic         [1:0] out_jobq_cb_done_valid_i,
    output logic         [1:0] out_jobq_cb_done_ready_o,
    input  dlp_cb_done_t [1:0] out_jobq_cb_done_i,

    // encode jobs, indexed by priority
    output logic          [1:0] jobq_enc_job_valid_o,
    input  logic          [1:0] enc_jobq_job_ready_i,
    output dlp_enc_job_t  [1:0] jobq_enc_job_o,
    output logic          [1:0] jobq_enc_abort_o,
    input  logic          [1:0] enc_jobq_done_valid_i,
    output logic          [1:0] jobq_enc_done_ready_o,
    input  dlp_enc_done_t [1:0] enc_jobq_done_i,
    output logic                jobq_axi_enc_lo_busy_o,

    // descriptor read client
    output logic         jobq_axi_rd_cmd_valid_o,
    input  logic         axi_jobq_rd_cmd_ready_i,
    output dlp_rd_cmd_t  jobq_axi_rd_cmd_o,
    output logic         jobq_axi_desc_hi_o,
    input  logic         axi_jobq_rd_beat_valid_i,
    output logic         jobq_axi_rd_beat_ready_o,
    input  dlp_rd_beat_t axi_jobq_rd_beat_i,

    // record write client
    output logic         jobq_axi_wr_cmd_valid_o,
    input  logic         axi_jobq_wr_cmd_ready_i,
    output dlp_wr_cmd_t  jobq_axi_wr_cmd_o,
    output logic         jobq_axi_rec_hi_o,
    output logic         jobq_axi_wr_beat_valid_o,
    input  logic         axi_jobq_wr_beat_ready_i,
    output dlp_wr_beat_t jobq_axi_wr_beat_o,
    input  logic         axi_jobq_wr_resp_valid_i,
    input  logic         axi_jobq_wr_resp_err_i,

    // AXI outcome
    input logic        [            1:0][JOBS_LO-1:0] axi_jobq_wr_idle_i,
    input logic                                       axi_jobq_rd_err_valid_i,
    input logic        [RD_CLIENT_W-1:0]              axi_jobq_rd_err_client_i,
    input logic        [ AXI_ADDR_W-1:0]              axi_jobq_rd_err_addr_i,
    input dlp_rd_tag_t                                axi_jobq_rd_err_tag_i,
    input logic                                       axi_jobq_wr_err_valid_i,
    input logic        [WR_CLIENT_W-1:0]              axi_jobq_wr_err_client_i,
    input logic        [  JOB_IDX_W-1:0]              axi_jobq_wr_err_job_i,
    input logic        [ AXI_ADDR_W-1:0]              axi_jobq_wr_err_addr_i
);

  localparam int unsigned RING_EVENTS = 5;
  localparam int unsigned EVENTS = 2 * RING_EVENTS + 2;
  localparam int unsigned FETCH_BURSTS = 2;
  localparam int unsigned FETCHES = 2 * FETCH_BURSTS;
  localparam int unsigned FETCH_PTR_W = $clog2(FETCHES);

  // outstanding transfers, oldest first
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0] hi;
  } order_t;

  function automatic order_t order_step(input order_t order, input logic pop, input logic push,
                                        input logic push_hi);
    order_t next;
    next = order;
    if (pop) begin
      next.valid = {1'b0, next.valid[1]};
      next.hi = {1'b0, next.hi[1]};
    end
    if (push) begin
      if (next.valid[0]) begin
        next.valid[1] = 1'b1;
        next.hi[1] = push_hi;
      end else begin
        next.valid[0] = 1'b1;
        next.hi[0] = push_hi;
      end
    end
    return next;
  endfunction

  // per-ring wiring
  logic [1:0] fetch_req;
  logic [1:0][AXI_ADDR_W-1:0] fetch_addr;
  logic [1:0][BEAT_LEN_W-1:0] fetch_len;
  logic [1:0] fetch_grant;
  logic [1:0] desc_valid;
  logic [1:0] hi_clock_run;
  logic [1:0] clock_run;
  logic [1:0] rd_err;
  logic [1:0] wr_err;
  logic wr_err_enc;
  logic [1:0] enc_busy;
  logic enc_hi_busy_unused;
  logic [1:0][TAG_W-1:0] rd_err_tag;
  logic [1:0][TAG_W-1:0] wr_err_tag;
  logic [1:0] rec_req;
  dlp_job_rec_t [1:0] rec;
  logic [1:0][AXI_ADDR_W-1:0] rec_addr;
  logic [1:0] rec_grant;
  logic [1:0] rec_issue_ring;
  logic [1:0] rec_pending;
  logic [1:0] rec_claim;
  logic [1:0] rec_resp_valid;
  logic [EVENTS-1:0] event_valid;
  dlp_err_entry_t [EVENTS-1:0] event_entry;

  assign hi_clock_run = {1'b0, clock_run[PRIO_HI]};
  assign out_jobq_cb_done_ready_o = '1;
  assign jobq_enc_done_ready_o = '1;
  assign jobq_axi_enc_lo_busy_o = enc_busy[PRIO_LO];
  assign enc_hi_busy_unused = enc_busy[PRIO_HI];

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    localparam int unsigned RING_JOBS = (ring == PRIO_HI) ? JOBS_HI : JOBS_LO;

    dlp_jobq_ring #(
        .RING_HI     (ring == PRIO_HI),
        .JOBS        (RING_JOBS),
        .FETCH_BURSTS(FETCH_BURSTS)
    ) u_ring (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .regs_ring_base_i  (regs_jobq_ring_base_i[ring]),
        .regs_ring_size_i  (regs_jobq_ring_size_i[ring]),
        .regs_ring_clear_i (regs_jobq_ring_clear_i[ring]),
        .regs_db_valid_i   (regs_jobq_db_valid_i[ring]),
        .regs_db_count_i   (regs_jobq_db_count_i),
        .regs_abort_valid_i(regs_jobq_abort_valid_i[ring]),
        .regs_abort_tag_i  (regs_jobq_abort_tag_i),
        .regs_oms_offset_i (regs_jobq_oms_offset_i),
        .regs_mem_latency_i(regs_jobq_mem_latency_i),
        .ring_fetch_idx_o  (jobq_regs_fetch_idx_o[ring]),
        .ring_done_idx_o   (jobq_regs_done_idx_o[ring]),
        .ring_done_adv_o   (jobq_regs_done_adv_o[ring]),
        .ring_running_o    (jobq_regs_running_o[ring]),
        .hi_clock_run_i    (hi_clock_run[ring]),
        .clock_run_o       (clock_run[ring]),
        .fetch_req_o       (fetch_req[ring]),
        .fetch_addr_o      (fetch_addr[ring]),
        .fetch_len_o       (fetch_len[ring]),
        .fetch_grant_i     (fetch_grant[ring]),
        .desc_valid_i      (desc_valid[ring]),
        .desc_i            (dlp_desc_t'(axi_jobq_rd_beat_i.data)),
        .desc_err_i        (axi_jobq_rd_beat_i.err),
        .desc_last_i       (axi_jobq_rd_beat_i.last),
        .task_valid_o      (jobq_rrec_task_valid_o[ring]),
        .task_ready_i      (jobq_rrec_task_ready_i[ring]),
        .task_o            (jobq_rrec_task_o[ring]),
        .cb_done_valid_i   (out_jobq_cb_done_valid_i[ring]),
        .cb_done_i         (out_jobq_cb_done_i[ring]),
        .enc_job_valid_o   (jobq_enc_job_valid_o[ring]),
        .enc_job_ready_i   (enc_jobq_job_ready_i[ring]),
        .enc_job_o         (jobq_enc_job_o[ring]),
        .enc_abort_o       (jobq_enc_abort_o[ring]),
        .enc_done_valid_i  (enc_jobq_done_valid_i[ring]),
        .enc_done_i        (enc_jobq_done_i[ring]),
        .enc_busy_o        (enc_busy[ring]),
        .wr_idle_i         (axi_jobq_wr_idle_i[ring][RING_JOBS-1:0]),
        .rd_err_i          (rd_err[ring]),
        .rd_err_slot_i     (axi_jobq_rd_err_tag_i.slot),
        .wr_err_i          (wr_err[ring]),
        .wr_err_enc_i      (wr_err_enc),
        .wr_err_job_i      (axi_jobq_wr_err_job_i),
        .rd_err_tag_o      (rd_err_tag[ring]),
        .wr_err_tag_o      (wr_err_tag[ring]),
        .rec_req_o         (rec_req[ring]),
        .rec_o             (rec[ring]),
        .rec_addr_o        (rec_addr[ring]),
        .rec_grant_i       (rec_grant[ring]),
        .rec_issue_i       (rec_issue_ring[ring]),
        .rec_pending_i     (rec_pending[ring]),
        .rec_claim_o       (rec_claim[ring]),
        .rec_resp_valid_i  (rec_resp_valid[ring]),
        .rec_resp_err_i    (axi_jobq_wr_resp_err_i),
        .log_fetch_valid_o (event_valid[ring*RING_EVENTS]),
        .log_fetch_o       (event_entry[ring*RING_EVENTS]),
        .log_desc_valid_o  (event_valid[ring*RING_EVENTS+1]),
        .log_desc_o        (event_entry[ring*RING_EVENTS+1]),
        .log_abort_valid_o (event_valid[ring*RING_EVENTS+2]),
        .log_abort_o       (event_entry[ring*RING_EVENTS+2]),
        .log_rec_valid_o   (event_valid[ring*RING_EVENTS+3]),
        .log_rec_o         (event_entry[ring*RING_EVENTS+3]),
        .log_late_valid_o  (event_valid[ring*RING_EVENTS+4]),
        .log_late_o        (event_entry[ring*RING_EVENTS+4])
    );
  end

  // descriptor fetch, one command per ring, high ring first
  logic [1:0] fetch_cmd_valid_q;
  logic [1:0][AXI_ADDR_W-1:0] fetch_cmd_addr_q;
  logic [1:0][BEAT_LEN_W-1:0] fetch_cmd_len_q;
  logic fetch_pick_hi;
  logic fetch_issue;
  logic fetch_beat_hi;

  // a normal-ring command waiting for a read slot gives way to a high-ring one
  assign fetch_pick_hi = fetch_cmd_valid_q[PRIO_HI];
  assign fetch_issue = jobq_axi_rd_cmd_valid_o && axi_jobq_rd_cmd_ready_i;

  for (genvar ring = 0; ring < 2; ring++) begin : g_fetch_cmd
    assign fetch_grant[ring] = !fetch_cmd_valid_q[ring] && fetch_req[ring];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_cmd_valid_q[ring] <= 1'b0;
        fetch_cmd_addr_q[ring] <= '0;
        fetch_cmd_len_q[ring] <= '0;
      end else if (fetch_grant[ring]) begin
        fetch_cmd_valid_q[ring] <= 1'b1;
        fetch_cmd_addr_q[ring] <= fetch_addr[ring];
        fetch_cmd_len_q[ring] <= fetch_len[ring];
      end else if (fetch_issue && fetch_pick_hi == (ring == PRIO_HI)) begin
        fetch_cmd_valid_q[ring] <= 1'b0;
      end
    end
  end

  assign jobq_axi_rd_cmd_valid_o = fetch_cmd_valid_q != '0;
  assign jobq_axi_rd_cmd_o = '{
          tag: '0,
          addr: fetch_cmd_addr_q[fetch_pick_hi],
          len: fetch_cmd_len_q[fetch_pick_hi]
      };
  assign jobq_axi_desc_hi_o = fetch_pick_hi;
  assign jobq_axi_rd_beat_ready_o = 1'b1;

  // bursts return in fetch order
  logic [FETCHES-1:0] fetch_order_hi_q;
  logic [FETCH_PTR_W-1:0] fetch_push_ptr_q;
  logic [FETCH_PTR_W-1:0] fetch_pop_ptr_q;
  logic fetch_pop;

  assign fetch_pop = axi_jobq_rd_beat_valid_i && axi_jobq_rd_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_order_hi_q <= '0;
      fetch_push_ptr_q <= '0;
      fetch_pop_ptr_q  <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_order_hi_q[fetch_push_ptr_q] <= fetch_pick_hi;
        fetch_push_ptr_q <= fetch_push_ptr_q + 1'b1;
      end
      if (fetch_pop) begin
        fetch_pop_ptr_q <= fetch_pop_ptr_q + 1'b1;
      end
    end
  end

  assign fetch_beat_hi = fetch_order_hi_q[fetch_pop_ptr_q];
  assign desc_valid[PRIO_HI] = axi_jobq_rd_beat_valid_i && fetch_beat_hi;
  assign desc_valid[PRIO_LO] = axi_jobq_rd_beat_valid_i && !fetch_beat_hi;

  // job records, one command per ring, high ring first
  logic [1:0] rec_cmd_valid_q;
  logic [1:0] rec_beat_valid_q;
  logic [1:0][AXI_ADDR_W-1:0] rec_addr_q;
  dlp_job_rec_t [1:0] rec_q;
  logic rec_pick_hi;
  logic rec_issue;
  logic rec_beat_hi;
  logic rec_beat_take;
  order_t rec_beat_order_q;
  order_t rec_order_q;

  // a normal-ring record waiting for its AW grant gives way to a high-ring one
  assign rec_pick_hi = rec_cmd_valid_q[PRIO_HI];
  assign rec_issue = jobq_axi_wr_cmd_valid_o && axi_jobq_wr_cmd_ready_i;

  // W takes the record beats in AW order
  assign rec_beat_hi = rec_beat_order_q.hi[0];
  assign rec_beat_take = jobq_axi_wr_beat_valid_o && axi_jobq_wr_beat_ready_i;

  for (genvar ring = 0; ring < 2; ring++) begin : g_rec_cmd
    logic issue_here;

    // a ring has at most one record between its grant and its write response
    assign rec_grant[ring] = rec_req[ring] && !rec_cmd_valid_q[ring] && !rec_beat_valid_q[ring];
    assign issue_here = rec_issue && rec_pick_hi == (ring == PRIO_HI);
    assign rec_issue_ring[ring] = issue_here;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_cmd_valid_q[ring]  <= 1'b0;
        rec_beat_valid_q[ring] <= 1'b0;
      end else begin
        if (rec_grant[ring]) begin
          rec_cmd_valid_q[ring] <= 1'b1;
        end else if (issue_here) begin
          rec_cmd_valid_q[ring]  <= 1'b0;
          rec_beat_valid_q[ring] <= 1'b1;
        end else if (rec_beat_take && rec_beat_hi == (ring == PRIO_HI)) begin
          rec_beat_valid_q[ring] <= 1'b0;
        end
      end
    end

    // the beat is offered once the AW is issued, so an abort can still mark the record before
    assign rec_pending[ring] = rec_cmd_valid_q[ring];

    always_ff @(posedge clk_i) begin
      if (rec_grant[ring]) begin
        rec_addr_q[ring] <= rec_addr[ring];
        rec_q[ring] <= rec[ring];
      end else begin
        if (rec_claim[ring]) begin
          rec_q[ring].aborted <= 1'b1;
          rec_q[ring].tb_crc_pass <= 1'b0;
        end

        // the clock is taken again when the arbiter grants the AW
        if (issue_here) begin
          rec_q[ring].cycles <= rec[ring].cycles;
          rec_q[ring].budget_overrun <= rec[ring].budget_overrun;
        end
      end
    end
  end

  assign jobq_axi_wr_cmd_valid_o = rec_cmd_valid_q != '0;
  assign jobq_axi_wr_cmd_o = '{addr: rec_addr_q[rec_pick_hi], len: '0, job: '0};
  assign jobq_axi_rec_hi_o = rec_pick_hi;
  assign jobq_axi_wr_beat_valid_o = rec_beat_order_q.valid[0];
  assign jobq_axi_wr_beat_o = '{data: rec_q[rec_beat_hi], strb: '1, last: 1'b1};

  // record beats and responses in AW order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_beat_order_q <= '0;
      rec_order_q <= '0;
    end else begin
      if (rec_beat_take || rec_issue) begin
        rec_beat_order_q <= order_step(rec_beat_order_q, rec_beat_take, rec_issue, rec_pick_hi);
      end
      if (axi_jobq_wr_resp_valid_i || rec_issue) begin
        rec_order_q <= order_step(rec_order_q, axi_jobq_wr_resp_valid_i, rec_issue, rec_pick_hi);
      end
    end
  end

  assign rec_resp_valid[PRIO_HI] = axi_jobq_wr_resp_valid_i && rec_order_q.hi[0];
  assign rec_resp_valid[PRIO_LO] = axi_jobq_wr_resp_valid_i && !rec_order_q.hi[0];

  // read errors by the tag of the burst, write errors by client priority
  logic rd_err_hi;
  logic rd_err_data;
  logic [CB_W-1:0] rd_err_cb_unused;
  logic wr_err_hi;
  logic wr_err_data;

  assign rd_err_data = axi_jobq_rd_err_client_i != RD_CLIENT_W'(RD_DESC);
  assign rd_err_hi = axi_jobq_rd_err_tag_i.ring;
  assign rd_err_cb_unused = axi_jobq_rd_err_tag_i.cb_index;
  assign rd_err[PRIO_HI] = axi_jobq_rd_err_valid_i && rd_err_data && rd_err_hi;
  assign rd_err[PRIO_LO] = axi_jobq_rd_err_valid_i && rd_err_data && !rd_err_hi;

  assign wr_err_data = axi_jobq_wr_err_client_i != WR_CLIENT_W'(WR_REC);
  assign wr_err_hi = axi_jobq_wr_err_client_i == WR_CLIENT_W'(WR_HARQ_HI)
      || axi_jobq_wr_err_client_i == WR_CLIENT_W'(WR_OUT_HI)
      || axi_jobq_wr_err_client_i == WR_CLIENT_W'(WR_ENC_HI);
  assign wr_err_enc = axi_jobq_wr_err_client_i == WR_CLIENT_W'(WR_ENC_LO)
      || axi_jobq_wr_err_client_i == WR_CLIENT_W'(WR_ENC_HI);
  assign wr_err[PRIO_HI] = axi_jobq_wr_err_valid_i && wr_err_data && wr_err_hi;
  assign wr_err[PRIO_LO] = axi_jobq_wr_err_valid_i && wr_err_data && !wr_err_hi;

  always_comb begin
    event_valid[2*RING_EVENTS] = rd_err != '0;
    event_entry[2*RING_EVENTS] = '0;
    event_entry[2*RING_EVENTS].code = ERR_AXI_READ;
    event_entry[2*RING_EVENTS].ring = rd_err_hi;
    event_entry[2*RING_EVENTS].channel = ERR_CHANNEL_READ;
    event_entry[2*RING_EVENTS].tag = rd_err_tag[rd_err_hi];
    event_entry[2*RING_EVENTS].axi_id = AXI_ID_W'(axi_jobq_rd_err_client_i);
    event_entry[2*RING_EVENTS].addr = axi_jobq_rd_err_addr_i;

    event_valid[2*RING_EVENTS+1] = wr_err != '0;
    event_entry[2*RING_EVENTS+1] = '0;
    event_entry[2*RING_EVENTS+1].code = ERR_AXI_WRITE;
    event_entry[2*RING_EVENTS+1].ring = wr_err_hi;
    event_entry[2*RING_EVENTS+1].channel = ERR_CHANNEL_WRITE;
    event_entry[2*RING_EVENTS+1].tag = wr_err_tag[wr_err_hi];
    event_entry[2*RING_EVENTS+1].axi_id = AXI_ID_W'(axi_jobq_wr_err_client_i);
    event_entry[2*RING_EVENTS+1].addr = axi_jobq_wr_err_addr_i;
  end

  dlp_jobq_log #(
      .SOURCES(EVENTS)
  ) u_log (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .event_valid_i        (event_valid),
      .event_i              (event_entry),
      .jobq_regs_err_valid_o(jobq_regs_err_valid_o),
      .jobq_regs_err_o      (jobq_regs_err_o),
      .jobq_regs_err_lost_o (jobq_regs_err_lost_o)
  );

endmodule
