module dlp_jobq_fetch_chk
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0] fetch_req_i,
    input logic [1:0] fetch_grant_i,
    input logic [1:0] fetch_cmd_valid_i,

    input logic        jobq_axi_rd_cmd_valid_o,
    input logic        axi_jobq_rd_cmd_ready_i,
    input dlp_rd_cmd_t jobq_axi_rd_cmd_o,
    input logic        jobq_axi_desc_hi_o,

    input logic                rec_issue_i,
    input logic [BUDGET_W-1:0] rec_cycles_i,
    input logic                rec_overrun_i,
    input logic                jobq_axi_wr_beat_valid_o,
    input logic [BUDGET_W-1:0] beat_cycles_i,
    input logic                beat_overrun_i
);

  // descriptor command
  a_fetch_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_rd_cmd_valid_o && !axi_jobq_rd_cmd_ready_i |=> jobq_axi_rd_cmd_valid_o);

  a_fetch_cmd_hi_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_rd_cmd_valid_o && !axi_jobq_rd_cmd_ready_i && jobq_axi_desc_hi_o
      |=> jobq_axi_desc_hi_o && $stable(
      jobq_axi_rd_cmd_o
  ));

  // a normal-ring command only gives way to a high-ring one
  a_fetch_cmd_lo_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_rd_cmd_valid_o && !axi_jobq_rd_cmd_ready_i && !jobq_axi_desc_hi_o
      |=> jobq_axi_desc_hi_o || $stable(
      jobq_axi_rd_cmd_o
  ));

  // a high-ring fetch waits for no normal-ring command
  a_fetch_hi_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_cmd_valid_i[PRIO_HI] |-> jobq_axi_rd_cmd_valid_o && jobq_axi_desc_hi_o);

  a_fetch_hi_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_req_i[PRIO_HI] && !fetch_cmd_valid_i[PRIO_HI] |-> fetch_grant_i[PRIO_HI]);

  // a record carries the clock of its AW grant
  a_rec_cycles_at_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_issue_i |=> jobq_axi_wr_beat_valid_o && beat_cycles_i == $past(
      rec_cycles_i
  ) && beat_overrun_i == $past(
      rec_overrun_i
  ));

endmodule

bind dlp_jobq dlp_jobq_fetch_chk u_fetch_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .fetch_req_i             (fetch_req),
    .fetch_grant_i           (fetch_grant),
    .fetch_cmd_valid_i       (fetch_cmd_valid_q),
    .jobq_axi_rd_cmd_valid_o (jobq_axi_rd_cmd_valid_o),
    .axi_jobq_rd_cmd_ready_i (axi_jobq_rd_cmd_ready_i),
    .jobq_axi_rd_cmd_o       (jobq_axi_rd_cmd_o),
    .jobq_axi_desc_hi_o      (jobq_axi_desc_hi_o),
    .rec_issue_i             (rec_issue),
    .rec_cycles_i            (rec[rec_hi_q].cycles),
    .rec_overrun_i           (rec[rec_hi_q].budget_overrun),
    .jobq_axi_wr_beat_valid_o(jobq_axi_wr_beat_valid_o),
    .beat_cycles_i           (rec_q.cycles),
    .beat_overrun_i          (rec_q.budget_overrun)
);
