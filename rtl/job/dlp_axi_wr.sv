module dlp_axi_wr
  import dlp_pkg::*;
#(
    localparam int unsigned CLIENT_W = $clog2(WR_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [WR_CLIENTS-1:0] client_axi_wr_cmd_valid_i,
    output logic        [WR_CLIENTS-1:0] axi_client_wr_cmd_ready_o,
    input  dlp_wr_cmd_t [WR_CLIENTS-1:0] client_axi_wr_cmd_i,
    input  logic                         jobq_axi_rec_hi_i,

    input  logic         [WR_CLIENTS-1:0] client_axi_wr_beat_valid_i,
    output logic         [WR_CLIENTS-1:0] axi_client_wr_beat_ready_o,
    input  dlp_wr_beat_t [WR_CLIENTS-1:0] client_axi_wr_beat_i,

    input  logic        [WR_CLIENTS-1:0] resp_wr_client_full_i,
    output logic                         wr_resp_issue_valid_o,
    output logic        [  CLIENT_W-1:0] wr_resp_issue_client_o,
    output dlp_wr_cmd_t                  wr_resp_issue_cmd_o,

    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,

    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i
);

  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  logic [WR_CLIENTS-1:0] client_hi;

  always_comb begin
    client_hi = '0;
    client_hi[WR_REC] = jobq_axi_rec_hi_i;
    client_hi[WR_HARQ_HI] = 1'b1;
    client_hi[WR_OUT_HI] = 1'b1;
    client_hi[WR_ENC_HI] = 1'b1;
  end

  // W order queue
  logic [ORDER_DEPTH-1:0][CLIENT_W-1:0] order_client_q;
  logic [ORDER_DEPTH-1:0][BEAT_LEN_W-1:0] order_len_q;
  logic [ORDER_W:0] order_push_ptr_q;
  logic [ORDER_W:0] order_pop_ptr_q;
  logic order_room;
  logic order_push;
  logic order_empty;
  logic order_pop;
  logic [CLIENT_W-1:0] order_head_client;
  logic [BEAT_LEN_W-1:0] order_head_len;

  assign order_room = (order_push_ptr_q - order_pop_ptr_q) < (ORDER_W + 1)'(ORDER_DEPTH - 1);
  assign order_empty = order_push_ptr_q == order_pop_ptr_q;
  assign order_head_client = order_client_q[order_pop_ptr_q[ORDER_W-1:0]];
  assign order_head_len = order_len_q[order_pop_ptr_q[ORDER_W-1:0]];

  // AW arbitration
  logic aw_valid_q;
  logic aw_load;
  logic [WR_CLIENTS-1:0] aw_req;
  logic aw_issue;
  logic [CLIENT_W-1:0] aw_grant_idx;
  logic [WR_CLIENTS-1:0] aw_grant;
  dlp_wr_cmd_t aw_cmd;

  assign aw_load = !aw_valid_q || m_axi_awready_i;
  assign aw_req = {WR_CLIENTS{aw_load && order_room}} & client_axi_wr_cmd_valid_i
      & ~resp_wr_client_full_i;

  dlp_axi_arb #(
      .CLIENTS(WR_CLIENTS)
  ) u_aw_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (aw_req),
      .hi_i         (client_hi),
      .take_i       (1'b1),
      .grant_valid_o(aw_issue),
      .grant_idx_o  (aw_grant_idx),
      .grant_o      (aw_grant)
  );

  assign aw_cmd = client_axi_wr_cmd_i[aw_grant_idx];
  assign axi_client_wr_cmd_ready_o = aw_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= aw_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_issue) begin
      m_axi_awid_o   <= AXI_ID_W'(aw_grant_idx);
      m_axi_awaddr_o <= aw_cmd.addr;
      m_axi_awlen_o  <= AXI_LEN_W'(aw_cmd.len);
    end
  end

  // W waits for the AW handshake to avoid write data ahead of its address
  assign order_push = aw_valid_q && m_axi_awready_i;

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_client_q[order_push_ptr_q[ORDER_W-1:0]] <= m_axi_awid_o[CLIENT_W-1:0];
      order_len_q[order_push_ptr_q[ORDER_W-1:0]] <= m_axi_awlen_o[BEAT_LEN_W-1:0];
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awsize_o = AXI_SIZE_64B;
  assign m_axi_awburst_o = AXI_BURST_INCR;

  assign wr_resp_issue_valid_o = aw_issue;
  assign wr_resp_issue_client_o = aw_grant_idx;
  assign wr_resp_issue_cmd_o = aw_cmd;

  // W in AW order
  logic w_valid_q;
  logic w_load;
  logic w_take;
  logic [BEAT_LEN_W-1:0] w_beat_q;
  dlp_wr_beat_t w_beat;
  logic w_last_unused;

  assign w_load = !w_valid_q || m_axi_wready_i;
  assign w_take = w_load && !order_empty && client_axi_wr_beat_valid_i[order_head_client];
  assign w_beat = client_axi_wr_beat_i[order_head_client];
  assign order_pop = w_take && (w_beat_q == order_head_len);
  assign w_last_unused = w_beat.last;

  always_comb begin
    axi_client_wr_beat_ready_o = '0;
    axi_client_wr_beat_ready_o[order_head_client] = w_load && !order_empty;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q <= '0;
      order_push_ptr_q <= '0;
      order_pop_ptr_q <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= w_take;
      end
      if (w_take) begin
        w_beat_q <= order_pop ? '0 : w_beat_q + 1'b1;
      end
      if (order_push) begin
        order_push_ptr_q <= order_push_ptr_q + 1'b1;
      end
      if (order_pop) begin
        order_pop_ptr_q <= order_pop_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      m_axi_wdata_o <= w_beat.data;
      m_axi_wstrb_o <= w_beat.strb;
      m_axi_wlast_o <= order_pop;
    end
  end

  assign m_axi_wvalid_o = w_valid_q;

endmodule
