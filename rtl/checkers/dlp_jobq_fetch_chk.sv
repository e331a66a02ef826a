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

    input logic              jobq_axi_wr_cmd_valid_o,
    input logic              axi_jobq_wr_cmd_ready_i,
    input dlp_wr_cmd_t       jobq_axi_wr_cmd_o,
    input logic              jobq_axi_rec_hi_o,
    input logic        [1:0] rec_cmd_valid_i,

    input logic                     rec_issue_i,
    input logic [1:0][BUDGET_W-1:0] rec_cycles_i,
    input logic [1:0]               rec_overrun_i,
    input logic [1:0][BUDGET_W-1:0] held_cycles_i,
    input logic [1:0]               held_overrun_i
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

  // record command
  a_rec_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_wr_cmd_valid_o && !axi_jobq_wr_cmd_ready_i |=> jobq_axi_wr_cmd_valid_o);

  a_rec_cmd_hi_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_wr_cmd_valid_o && !axi_jobq_wr_cmd_ready_i && jobq_axi_rec_hi_o
      |=> jobq_axi_rec_hi_o && $stable(
      jobq_axi_wr_cmd_o
  ));

  a_rec_cmd_lo_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobq_axi_wr_cmd_valid_o && !axi_jobq_wr_cmd_ready_i && !jobq_axi_rec_hi_o
      |=> jobq_axi_rec_hi_o || $stable(
      jobq_axi_wr_cmd_o
  ));

  a_rec_hi_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_cmd_valid_i[PRIO_HI] |-> jobq_axi_wr_cmd_valid_o && jobq_axi_rec_hi_o);

  // a record carries the clock of its AW grant
  logic issue_hi_q;
  logic [BUDGET_W-1:0] issue_cycles_q;
  logic issue_overrun_q;

  always_ff @(posedge clk_i) begin
    issue_hi_q <= jobq_axi_rec_hi_o;
    issue_cycles_q <= rec_cycles_i[jobq_axi_rec_hi_o];
    issue_overrun_q <= rec_overrun_i[jobq_axi_rec_hi_o];
  end

  a_rec_cycles_at_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_issue_i |=> held_cycles_i[issue_hi_q] == issue_cycles_q
      && held_overrun_i[issue_hi_q] == issue_overrun_q);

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
    .jobq_axi_wr_cmd_valid_o (jobq_axi_wr_cmd_valid_o),
    .axi_jobq_wr_cmd_ready_i (axi_jobq_wr_cmd_ready_i),
    .jobq_axi_wr_cmd_o       (jobq_axi_wr_cmd_o),
    .jobq_axi_rec_hi_o       (jobq_axi_rec_hi_o),
    .rec_cmd_valid_i         (rec_cmd_valid_q),
    .rec_issue_i             (rec_issue),
    .rec_cycles_i            ({rec[1].cycles, rec[0].cycles}),
    .rec_overrun_i           ({rec[1].budget_overrun, rec[0].budget_overrun}),
    .held_cycles_i           ({rec_q[1].cycles, rec_q[0].cycles}),
    .held_overrun_i          ({rec_q[1].budget_overrun, rec_q[0].budget_overrun})
);
