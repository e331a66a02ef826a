module dlp_axi_chk
  import dlp_pkg::*;
(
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
    input logic                  m_axi_rready_o,

    input logic         [WR_CLIENTS-1:0] client_axi_wr_beat_valid_i,
    input logic         [WR_CLIENTS-1:0] axi_client_wr_beat_ready_o,
    input dlp_wr_beat_t [WR_CLIENTS-1:0] client_axi_wr_beat_i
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
    .m_axi_rready_o            (m_axi_rready_o),
    .client_axi_wr_beat_valid_i(client_axi_wr_beat_valid_i),
    .axi_client_wr_beat_ready_o(axi_client_wr_beat_ready_o),
    .client_axi_wr_beat_i      (client_axi_wr_beat_i)
);

// descriptor and job-record commands with their ring
bind dlp_axi dlp_hs_chk #(
    .WIDTH($bits(dlp_pkg::dlp_rd_cmd_t) + 1)
) u_desc_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_rd_cmd_valid_i[dlp_pkg::RD_DESC]),
    .ready_i  (axi_client_rd_cmd_ready_o[dlp_pkg::RD_DESC]),
    .payload_i({jobq_axi_desc_hi_i, client_axi_rd_cmd_i[dlp_pkg::RD_DESC]})
);

bind dlp_axi dlp_hs_chk #(
    .WIDTH($bits(dlp_pkg::dlp_wr_cmd_t) + 1)
) u_rec_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_wr_cmd_valid_i[dlp_pkg::WR_REC]),
    .ready_i  (axi_client_wr_cmd_ready_o[dlp_pkg::WR_REC]),
    .payload_i({jobq_axi_rec_hi_i, client_axi_wr_cmd_i[dlp_pkg::WR_REC]})
);

// every client slot, the encoder's included
bind dlp_axi dlp_hs_chk #(
    .CHANNELS(dlp_pkg::RD_CLIENTS),
    .WIDTH   ($bits(dlp_pkg::dlp_rd_cmd_t))
) u_rd_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (client_axi_rd_cmd_valid_i),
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
    .valid_i  (client_axi_wr_cmd_valid_i),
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
