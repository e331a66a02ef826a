module dlp_axi_chk
  import dlp_pkg::*;
#(
    parameter  int unsigned PENDING_W   = 7,
    localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS),
    localparam int unsigned JOB_HI_W    = $clog2(JOBS_HI)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  AXI_ID_W-1:0] m_axi_awid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    input logic [           2:0] m_axi_awsize_o,
    input logic [           1:0] m_axi_awburst_o,
    input logic                  m_axi_awvalid_o,
    input logic                  m_axi_awready_i,
    input logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    input logic                  m_axi_wlast_o,
    input logic                  m_axi_wvalid_o,
    input logic                  m_axi_wready_i,
    input logic                  m_axi_bready_o,
    input logic [  AXI_ID_W-1:0] m_axi_arid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    input logic [           2:0] m_axi_arsize_o,
    input logic [           1:0] m_axi_arburst_o,
    input logic                  m_axi_arvalid_o,
    input logic                  m_axi_arready_i,
    input logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rvalid_i,
    input logic                  m_axi_rready_o,

    input logic        [RD_CLIENTS-1:0] client_axi_rd_cmd_valid_i,
    input logic        [RD_CLIENTS-1:0] axi_client_rd_cmd_ready_o,
    input dlp_rd_cmd_t [RD_CLIENTS-1:0] client_axi_rd_cmd_i,

    input logic         [WR_CLIENTS-1:0] client_axi_wr_beat_valid_i,
    input logic         [WR_CLIENTS-1:0] axi_client_wr_beat_ready_o,
    input dlp_wr_beat_t [WR_CLIENTS-1:0] client_axi_wr_beat_i,

    input logic                          axi_jobq_rd_err_valid_o,
    input logic        [RD_CLIENT_W-1:0] axi_jobq_rd_err_client_o,
    input logic        [ AXI_ADDR_W-1:0] axi_jobq_rd_err_addr_o,
    input dlp_rd_tag_t                   axi_jobq_rd_err_tag_o,

    // per-job write counters
    input logic                                wr_issue_counted_i,
    input logic                                wr_issue_hi_i,
    input logic [JOB_IDX_W-1:0]                wr_issue_job_i,
    input logic                                wr_resp_counted_i,
    input logic                                wr_resp_hi_i,
    input logic [JOB_IDX_W-1:0]                wr_resp_job_i,
    input logic [  JOBS_LO-1:0][PENDING_W-1:0] wr_pending_lo_i,
    input logic [  JOBS_HI-1:0][PENDING_W-1:0] wr_pending_hi_i
);

  localparam int unsigned BURST_BYTES_W = 9;
  localparam int unsigned BEAT_BYTES_W = 6;
  localparam int unsigned LEN_FIFO_DEPTH = 16;
  localparam int unsigned LEN_FIFO_W = $clog2(LEN_FIFO_DEPTH);

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_arvalid_o && !m_axi_awvalid_o
      && !m_axi_wvalid_o && !m_axi_rready_o && !m_axi_bready_o);

  // payload held until ready
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable(
      {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o}
  ));
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable(
      {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o}
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  // burst shape
  function automatic logic burst_legal(input logic [BURST_BYTES_W-1:0] addr,
                                       input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                       input logic [1:0] burst);
    logic [AXI_LEN_W:0] end_beat;
    end_beat = {1'b0, len} + (AXI_LEN_W + 1)'(addr[BURST_BYTES_W-1:BEAT_BYTES_W]);
    return len < AXI_LEN_W'(BURST_BEATS_MAX) && end_beat < (AXI_LEN_W + 1)'(BURST_BEATS_MAX)
        && addr[BEAT_BYTES_W-1:0] == '0 && size == AXI_SIZE_64B && burst == AXI_BURST_INCR;
  endfunction

  a_ar_burst_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |-> burst_legal(
      m_axi_araddr_o[BURST_BYTES_W-1:0], m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o
  ));
  a_aw_burst_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |-> burst_legal(
      m_axi_awaddr_o[BURST_BYTES_W-1:0], m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o
  ));
  a_ar_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> m_axi_arid_o < AXI_ID_W'(RD_CLIENTS));
  a_aw_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o |-> m_axi_awid_o < AXI_ID_W'(WR_CLIENTS));

  // wlast against burst length
  logic aw_fire;
  logic [LEN_FIFO_DEPTH-1:0][AXI_LEN_W-1:0] len_fifo_q;
  logic [LEN_FIFO_W:0] len_push_q;
  logic [LEN_FIFO_W:0] len_pop_q;
  logic [AXI_LEN_W-1:0] w_count_q;
  logic [AXI_LEN_W-1:0] len_head;
  logic len_empty;
  logic w_fire;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign len_head = len_fifo_q[len_pop_q[LEN_FIFO_W-1:0]];
  assign len_empty = len_push_q == len_pop_q;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_push_q <= '0;
      len_pop_q  <= '0;
      w_count_q  <= '0;
    end else begin
      if (aw_fire) begin
        len_push_q <= len_push_q + 1'b1;
      end
      if (w_fire) begin
        w_count_q <= m_axi_wlast_o ? '0 : w_count_q + 1'b1;
        if (m_axi_wlast_o) begin
          len_pop_q <= len_pop_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      len_fifo_q[len_push_q[LEN_FIFO_W-1:0]] <= m_axi_awlen_o;
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> !len_empty);
  a_wlast_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire |-> m_axi_wlast_o == (w_count_q == len_head));

  // a client beat taken is the next W beat
  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_wr_client
    a_wr_beat_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_axi_wr_beat_valid_i[client] && axi_client_wr_beat_ready_o[client]
        |=> m_axi_wlast_o == $past(
        client_axi_wr_beat_i[client].last
    ));
  end

  // A client's bursts are answered in command order. A failing burst is reported two cycles
  // after its last beat, with the tag of its command.
  localparam int unsigned TAG_FIFO_DEPTH = READ_SLOTS;
  localparam int unsigned TAG_FIFO_W = $clog2(TAG_FIFO_DEPTH);

  dlp_rd_cmd_t [RD_CLIENTS-1:0][TAG_FIFO_DEPTH-1:0] tag_fifo_q;
  logic [RD_CLIENTS-1:0][TAG_FIFO_W:0] tag_push_q;
  logic [RD_CLIENTS-1:0][TAG_FIFO_W:0] tag_pop_q;
  logic [RD_CLIENTS-1:0][BEAT_LEN_W-1:0] tag_beat_q;
  logic [RD_CLIENTS-1:0] tag_err_q;
  logic r_fire;
  logic [RD_CLIENT_W-1:0] r_client;
  logic r_known;
  dlp_rd_cmd_t r_cmd;
  logic r_burst_end;
  logic [1:0] exp_valid_q;
  logic [1:0][RD_CLIENT_W-1:0] exp_client_q;
  logic [1:0][AXI_ADDR_W-1:0] exp_addr_q;
  dlp_rd_tag_t [1:0] exp_tag_q;
  logic unused_resp;

  assign unused_resp = m_axi_rresp_i[0];

  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign r_client = m_axi_rid_i[RD_CLIENT_W-1:0];
  assign r_known = r_fire && m_axi_rid_i < AXI_ID_W'(RD_CLIENTS)
      && tag_push_q[r_client] != tag_pop_q[r_client];
  assign r_cmd = tag_fifo_q[r_client][tag_pop_q[r_client][TAG_FIFO_W-1:0]];
  assign r_burst_end = tag_beat_q[r_client] == r_cmd.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_push_q <= '0;
      tag_pop_q <= '0;
      tag_beat_q <= '0;
      tag_err_q <= '0;
      exp_valid_q <= '0;
      exp_client_q <= '0;
      exp_addr_q <= '0;
      exp_tag_q <= '0;
    end else begin
      for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
        if (client_axi_rd_cmd_valid_i[client] && axi_client_rd_cmd_ready_o[client]) begin
          tag_push_q[client] <= tag_push_q[client] + 1'b1;
        end
        if (r_known && r_client == RD_CLIENT_W'(client)) begin
          tag_beat_q[client] <= r_burst_end ? '0 : tag_beat_q[client] + 1'b1;
          tag_err_q[client]  <= !r_burst_end && (tag_err_q[client] || m_axi_rresp_i[1]);
          if (r_burst_end) begin
            tag_pop_q[client] <= tag_pop_q[client] + 1'b1;
          end
        end
      end
      exp_valid_q[0] <= r_known && r_burst_end && (tag_err_q[r_client] || m_axi_rresp_i[1]);
      exp_client_q[0] <= r_client;
      exp_addr_q[0] <= r_cmd.addr;
      exp_tag_q[0] <= r_cmd.tag;
      exp_valid_q[1] <= exp_valid_q[0];
      exp_client_q[1] <= exp_client_q[0];
      exp_addr_q[1] <= exp_addr_q[0];
      exp_tag_q[1] <= exp_tag_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      if (client_axi_rd_cmd_valid_i[client] && axi_client_rd_cmd_ready_o[client]) begin
        tag_fifo_q[client][tag_push_q[client][TAG_FIFO_W-1:0]] <= client_axi_rd_cmd_i[client];
      end
    end
  end

  a_rd_err_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_jobq_rd_err_valid_o == exp_valid_q[1] && (!exp_valid_q[1]
      || (axi_jobq_rd_err_client_o == exp_client_q[1]
      && axi_jobq_rd_err_addr_o == exp_addr_q[1] && axi_jobq_rd_err_tag_o == exp_tag_q[1])));

  // descriptor fetches carry no tag, and a data client tags its own ring
  a_rd_desc_tag_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_axi_rd_cmd_valid_i[RD_DESC] |-> client_axi_rd_cmd_i[RD_DESC].tag == '0);

  for (genvar client = 1; client < RD_CLIENTS; client++) begin : g_rd_client
    a_rd_tag_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_axi_rd_cmd_valid_i[client]
        |-> client_axi_rd_cmd_i[client].tag.ring
        == (client == RD_LLR_HI || client == RD_HARQ_HI || client == RD_ENC_HI));
  end

  // data writes counted per ring and job index, a high-ring index inside its table
  a_wr_job_hi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_issue_counted_i && wr_issue_hi_i |-> wr_issue_job_i < JOB_IDX_W'(JOBS_HI));
  a_wr_pending_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_issue_counted_i |-> (wr_issue_hi_i ? wr_pending_hi_i[JOB_HI_W'(wr_issue_job_i)]
      : wr_pending_lo_i[wr_issue_job_i]) != '1);
  a_wr_pending_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_resp_counted_i |-> (wr_resp_hi_i ? wr_pending_hi_i[JOB_HI_W'(wr_resp_job_i)]
      : wr_pending_lo_i[wr_resp_job_i]) != '0);

endmodule

bind dlp_axi dlp_axi_chk u_axi_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .m_axi_awid_o              (m_axi_awid_o),
    .m_axi_awaddr_o            (m_axi_awaddr_o),
    .m_axi_awlen_o             (m_axi_awlen_o),
    .m_axi_awsize_o            (m_axi_awsize_o),
    .m_axi_awburst_o           (m_axi_awburst_o),
    .m_axi_awvalid_o           (m_axi_awvalid_o),
    .m_axi_awready_i           (m_axi_awready_i),
    .m_axi_wdata_o             (m_axi_wdata_o),
    .m_axi_wstrb_o             (m_axi_wstrb_o),
    .m_axi_wlast_o             (m_axi_wlast_o),
    .m_axi_wvalid_o            (m_axi_wvalid_o),
    .m_axi_wready_i            (m_axi_wready_i),
    .m_axi_bready_o            (m_axi_bready_o),
    .m_axi_arid_o              (m_axi_arid_o),
    .m_axi_araddr_o            (m_axi_araddr_o),
    .m_axi_arlen_o             (m_axi_arlen_o),
    .m_axi_arsize_o            (m_axi_arsize_o),
    .m_axi_arburst_o           (m_axi_arburst_o),
    .m_axi_arvalid_o           (m_axi_arvalid_o),
    .m_axi_arready_i           (m_axi_arready_i),
    .m_axi_rid_i               (m_axi_rid_i),
    .m_axi_rresp_i             (m_axi_rresp_i),
    .m_axi_rvalid_i            (m_axi_rvalid_i),
    .m_axi_rready_o            (m_axi_rready_o),
    .client_axi_rd_cmd_valid_i (client_axi_rd_cmd_valid_i),
    .axi_client_rd_cmd_ready_o (axi_client_rd_cmd_ready_o),
    .client_axi_rd_cmd_i       (client_axi_rd_cmd_i),
    .client_axi_wr_beat_valid_i(client_axi_wr_beat_valid_i),
    .axi_client_wr_beat_ready_o(axi_client_wr_beat_ready_o),
    .client_axi_wr_beat_i      (client_axi_wr_beat_i),
    .axi_jobq_rd_err_valid_o   (axi_jobq_rd_err_valid_o),
    .axi_jobq_rd_err_client_o  (axi_jobq_rd_err_client_o),
    .axi_jobq_rd_err_addr_o    (axi_jobq_rd_err_addr_o),
    .axi_jobq_rd_err_tag_o     (axi_jobq_rd_err_tag_o),
    .wr_issue_counted_i        (u_resp.issue_counted),
    .wr_issue_hi_i             (u_resp.issue_hi),
    .wr_issue_job_i            (u_resp.wr_resp_issue_cmd_i.job),
    .wr_resp_counted_i         (u_resp.resp_counted),
    .wr_resp_hi_i              (u_resp.resp_hi),
    .wr_resp_job_i             (u_resp.b_job_s1),
    .wr_pending_lo_i           (u_resp.pending_lo_q),
    .wr_pending_hi_i           (u_resp.pending_hi_q)
);

// high-ring descriptor and job-record commands with their ring, the normal-ring ones in
// dlp_jobq_cmd_chk
bind dlp_axi dlp_hs_chk #(
    .WIDTH($bits(dlp_pkg::dlp_rd_cmd_t) + 1)
) u_desc_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_rd_cmd_valid_i[dlp_pkg::RD_DESC] && jobq_axi_desc_hi_i),
    .ready_i  (axi_client_rd_cmd_ready_o[dlp_pkg::RD_DESC]),
    .payload_i({jobq_axi_desc_hi_i, client_axi_rd_cmd_i[dlp_pkg::RD_DESC]})
);

bind dlp_axi dlp_hs_chk #(
    .WIDTH($bits(dlp_pkg::dlp_wr_cmd_t) + 1)
) u_rec_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_wr_cmd_valid_i[dlp_pkg::WR_REC] && jobq_axi_rec_hi_i),
    .ready_i  (axi_client_wr_cmd_ready_o[dlp_pkg::WR_REC]),
    .payload_i({jobq_axi_rec_hi_i, client_axi_wr_cmd_i[dlp_pkg::WR_REC]})
);

// every data client, the encoder's included
bind dlp_axi dlp_hs_chk #(
    .CHANNELS(dlp_pkg::RD_CLIENTS),
    .WIDTH   ($bits(dlp_pkg::dlp_rd_cmd_t))
) u_rd_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_rd_cmd_valid_i & ~(dlp_pkg::RD_CLIENTS)'(1 << dlp_pkg::RD_DESC)),
    .ready_i  (axi_client_rd_cmd_ready_o),
    .payload_i(client_axi_rd_cmd_i)
);

bind dlp_axi dlp_hs_chk #(
    .CHANNELS(dlp_pkg::RD_CLIENTS),
    .WIDTH   ($bits(dlp_pkg::dlp_rd_beat_t))
) u_rd_beat_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (axi_client_rd_beat_valid_o),
    .ready_i  (client_axi_rd_beat_ready_i),
    .payload_i(axi_client_rd_beat_o)
);

bind dlp_axi dlp_hs_chk #(
    .CHANNELS(dlp_pkg::WR_CLIENTS),
    .WIDTH   ($bits(dlp_pkg::dlp_wr_cmd_t))
) u_wr_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_wr_cmd_valid_i & ~(dlp_pkg::WR_CLIENTS)'(1 << dlp_pkg::WR_REC)),
    .ready_i  (axi_client_wr_cmd_ready_o),
    .payload_i(client_axi_wr_cmd_i)
);

bind dlp_axi dlp_hs_chk #(
    .CHANNELS(dlp_pkg::WR_CLIENTS),
    .WIDTH   ($bits(dlp_pkg::dlp_wr_beat_t))
) u_wr_beat_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_wr_beat_valid_i),
    .ready_i  (axi_client_wr_beat_ready_o),
    .payload_i(client_axi_wr_beat_i)
);
