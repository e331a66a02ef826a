module dlp_jobq_cmd_chk
  import dlp_pkg::*;
#(
    parameter  int unsigned FETCHES = 4,
    localparam int unsigned QUEUE   = 2 * FETCHES
) (
    input logic clk_i,
    input logic rst_ni,

    // descriptor fetch
    input logic [1:0] fetch_req_i,
    input logic [1:0] fetch_grant_i,

    input logic        jobq_axi_rd_cmd_valid_o,
    input logic        axi_jobq_rd_cmd_ready_i,
    input dlp_rd_cmd_t jobq_axi_rd_cmd_o,
    input logic        jobq_axi_desc_hi_o,
    input logic        axi_jobq_rd_beat_valid_i,
    input logic        beat_last_i,
    input logic [1:0]  desc_valid_i,

    // job records
    input logic                     jobq_axi_wr_cmd_valid_o,
    input logic                     axi_jobq_wr_cmd_ready_i,
    input dlp_wr_cmd_t              jobq_axi_wr_cmd_o,
    input logic                     jobq_axi_rec_hi_o,
    input logic                     beat_hi_i,
    input logic                     jobq_axi_wr_beat_valid_o,
    input logic                     axi_jobq_wr_beat_ready_i,
    input dlp_job_rec_t             beat_rec_i,
    input logic [1:0][BUDGET_W-1:0] ring_clock_i,
    input logic [1:0]               ring_overrun_i,
    input logic [1:0]               rec_resp_valid_i,
    input logic [1:0]               log_late_valid_i
);

  // descriptor command at 0, record command at 1
  localparam int unsigned RD_CMD_W = $bits(dlp_rd_cmd_t);
  localparam int unsigned WR_CMD_W = $bits(dlp_wr_cmd_t);
  localparam int unsigned CMD_W = RD_CMD_W > WR_CMD_W ? RD_CMD_W : WR_CMD_W;

  logic [1:0] cmd_valid;
  logic [1:0] cmd_ready;
  logic [1:0] cmd_hi;
  logic [1:0][CMD_W-1:0] cmd;

  assign cmd_valid = {jobq_axi_wr_cmd_valid_o, jobq_axi_rd_cmd_valid_o};
  assign cmd_ready = {axi_jobq_wr_cmd_ready_i, axi_jobq_rd_cmd_ready_i};
  assign cmd_hi    = {jobq_axi_rec_hi_o, jobq_axi_desc_hi_o};
  assign cmd       = {CMD_W'(jobq_axi_wr_cmd_o), CMD_W'(jobq_axi_rd_cmd_o)};

  // a waiting normal-ring command gives way to high-ring ones only, and comes back unchanged
  for (genvar kind = 0; kind < 2; kind++) begin : g_give_way
    logic lo_offer;
    logic lo_wait_q;
    logic [CMD_W-1:0] lo_cmd_q;

    assign lo_offer = cmd_valid[kind] && !cmd_hi[kind];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lo_wait_q <= 1'b0;
        lo_cmd_q  <= '0;
      end else if (lo_offer) begin
        lo_wait_q <= !cmd_ready[kind];
        lo_cmd_q  <= cmd[kind];
      end
    end

    a_lo_waits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lo_wait_q |-> cmd_valid[kind]);

    a_lo_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lo_offer && lo_wait_q |-> cmd[kind] == lo_cmd_q);
  end

  // high-ring fetch
  a_fetch_hi_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_grant_i[PRIO_HI] |=> jobq_axi_rd_cmd_valid_o && jobq_axi_desc_hi_o);

  a_fetch_hi_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_req_i[PRIO_HI] && !(jobq_axi_rd_cmd_valid_o && jobq_axi_desc_hi_o)
      |-> fetch_grant_i[PRIO_HI]);

  // bursts in flight by ring, oldest first
  logic fetch_issue;
  logic fetch_pop;
  logic [QUEUE-1:0] queue_hi_q;
  logic [$clog2(QUEUE+1)-1:0] queue_count_q;

  assign fetch_issue = jobq_axi_rd_cmd_valid_o && axi_jobq_rd_cmd_ready_i;
  assign fetch_pop   = axi_jobq_rd_beat_valid_i && beat_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_hi_q <= '0;
      queue_count_q <= '0;
    end else begin
      logic [QUEUE-1:0] queue;
      logic [$clog2(QUEUE+1)-1:0] count;
      queue = queue_hi_q;
      count = queue_count_q;
      if (fetch_pop && count != '0) begin
        queue = queue >> 1;
        count = count - 1'b1;
      end
      if (fetch_issue && int'(count) < QUEUE) begin
        queue[count[$clog2(QUEUE)-1:0]] = jobq_axi_desc_hi_o;
        count = count + 1'b1;
      end
      queue_hi_q <= queue;
      queue_count_q <= count;
    end
  end

  a_fetch_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_issue |-> int'(queue_count_q) < FETCHES);

  a_fetch_beat_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_jobq_rd_beat_valid_i |-> queue_count_q != '0
      && desc_valid_i == (queue_hi_q[0] ? 2'b10 : 2'b01));

  // each record carries its ring clock of its AW grant
  logic rec_issue;
  logic [1:0][BUDGET_W-1:0] issue_clock_q;
  logic [1:0] issue_overrun_q;
  logic [1:0] sent_overrun_q;
  logic [1:0] b_overrun_q;

  assign rec_issue = jobq_axi_wr_cmd_valid_o && axi_jobq_wr_cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_clock_q <= '0;
      issue_overrun_q <= '0;
      sent_overrun_q <= '0;
      b_overrun_q <= '0;
    end else begin
      b_overrun_q <= ring_overrun_i;
      if (rec_issue) begin
        issue_clock_q[jobq_axi_rec_hi_o] <= ring_clock_i[jobq_axi_rec_hi_o];
        issue_overrun_q[jobq_axi_rec_hi_o] <= ring_overrun_i[jobq_axi_rec_hi_o];
      end
      if (jobq_axi_wr_beat_valid_o && axi_jobq_wr_beat_ready_i) begin
        sent_overrun_q[beat_hi_i] <= beat_rec_i.budget_overrun;
      end
    end
  end

  a_rec_cycles_at_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_wr_beat_valid_o |-> beat_rec_i.cycles == issue_clock_q[beat_hi_i]
      && beat_rec_i.budget_overrun == issue_overrun_q[beat_hi_i]);

  // code 9 exactly when the clock passed the budget in the cycle of the B handshake, one cycle
  // before the response, after the record was sent without overrun
  for (genvar ring = 0; ring < 2; ring++) begin : g_late
    a_late_after_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_resp_valid_i[ring] |-> log_late_valid_i[ring]
        == (b_overrun_q[ring] && !sent_overrun_q[ring]));
  end

  logic unused_rec;
  assign unused_rec = ^beat_rec_i;
endmodule

bind dlp_jobq dlp_jobq_cmd_chk #(
    .FETCHES(FETCHES)
) u_cmd_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .fetch_req_i             (fetch_req),
    .fetch_grant_i           (fetch_grant),
    .jobq_axi_rd_cmd_valid_o (jobq_axi_rd_cmd_valid_o),
    .axi_jobq_rd_cmd_ready_i (axi_jobq_rd_cmd_ready_i),
    .jobq_axi_rd_cmd_o       (jobq_axi_rd_cmd_o),
    .jobq_axi_desc_hi_o      (jobq_axi_desc_hi_o),
    .axi_jobq_rd_beat_valid_i(axi_jobq_rd_beat_valid_i),
    .beat_last_i             (axi_jobq_rd_beat_i.last),
    .desc_valid_i            (desc_valid),
    .jobq_axi_wr_cmd_valid_o (jobq_axi_wr_cmd_valid_o),
    .axi_jobq_wr_cmd_ready_i (axi_jobq_wr_cmd_ready_i),
    .jobq_axi_wr_cmd_o       (jobq_axi_wr_cmd_o),
    .jobq_axi_rec_hi_o       (jobq_axi_rec_hi_o),
    .beat_hi_i               (rec_beat_hi),
    .jobq_axi_wr_beat_valid_o(jobq_axi_wr_beat_valid_o),
    .axi_jobq_wr_beat_ready_i(axi_jobq_wr_beat_ready_i),
    .beat_rec_i              (dlp_pkg::dlp_job_rec_t'(jobq_axi_wr_beat_o.data[$bits(
        dlp_pkg::dlp_job_rec_t
    )-1:0])),
    .ring_clock_i            ({g_ring[1].u_ring.clock_q, g_ring[0].u_ring.clock_q}),
    .ring_overrun_i          ({rec[1].budget_overrun, rec[0].budget_overrun}),
    .rec_resp_valid_i        (rec_resp_valid),
    .log_late_valid_i        ({event_valid[RING_EVENTS+4], event_valid[4]})
);
