module dlp_axi
  import dlp_pkg::*;
#(
    localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS),
    localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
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
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // read clients
    input  logic         [RD_CLIENTS-1:0] client_axi_rd_cmd_valid_i,
    output logic         [RD_CLIENTS-1:0] axi_client_rd_cmd_ready_o,
    input  dlp_rd_cmd_t  [RD_CLIENTS-1:0] client_axi_rd_cmd_i,
    output logic         [RD_CLIENTS-1:0] axi_client_rd_beat_valid_o,
    input  logic         [RD_CLIENTS-1:0] client_axi_rd_beat_ready_i,
    output dlp_rd_beat_t [RD_CLIENTS-1:0] axi_client_rd_beat_o,
    input  logic                          jobq_axi_desc_hi_i,
    input  logic                          jobq_axi_enc_lo_busy_i,

    // write clients
    input  logic         [WR_CLIENTS-1:0] client_axi_wr_cmd_valid_i,
    output logic         [WR_CLIENTS-1:0] axi_client_wr_cmd_ready_o,
    input  dlp_wr_cmd_t  [WR_CLIENTS-1:0] client_axi_wr_cmd_i,
    input  logic         [WR_CLIENTS-1:0] client_axi_wr_beat_valid_i,
    output logic         [WR_CLIENTS-1:0] axi_client_wr_beat_ready_o,
    input  dlp_wr_beat_t [WR_CLIENTS-1:0] client_axi_wr_beat_i,
    output logic         [WR_CLIENTS-1:0] axi_client_wr_resp_valid_o,
    output logic         [WR_CLIENTS-1:0] axi_client_wr_resp_err_o,
    input  logic                          jobq_axi_rec_hi_i,

    // HARQ write-backs with AWs still to issue
    input logic [1:0] harq_axi_wb_open_i,
    input logic [1:0][JOB_IDX_W-1:0] harq_axi_wb_job_i,

    // job queue
    output logic        [            1:0][JOBS_LO-1:0] axi_jobq_wr_idle_o,
    output logic                                       axi_jobq_rd_err_valid_o,
    output logic        [RD_CLIENT_W-1:0]              axi_jobq_rd_err_client_o,
    output logic        [ AXI_ADDR_W-1:0]              axi_jobq_rd_err_addr_o,
    output dlp_rd_tag_t                                axi_jobq_rd_err_tag_o,
    output logic                                       axi_jobq_wr_err_valid_o,
    output logic        [WR_CLIENT_W-1:0]              axi_jobq_wr_err_client_o,
    output logic        [  JOB_IDX_W-1:0]              axi_jobq_wr_err_job_o,
    output logic        [ AXI_ADDR_W-1:0]              axi_jobq_wr_err_addr_o
);

  logic wr_resp_issue_valid;
  logic [WR_CLIENT_W-1:0] wr_resp_issue_client;
  dlp_wr_cmd_t wr_resp_issue_cmd;
  logic [WR_CLIENTS-1:0] resp_wr_client_full;

  dlp_axi_rd u_rd (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .client_axi_rd_cmd_valid_i (client_axi_rd_cmd_valid_i),
      .axi_client_rd_cmd_ready_o (axi_client_rd_cmd_ready_o),
      .client_axi_rd_cmd_i       (client_axi_rd_cmd_i),
      .jobq_axi_desc_hi_i        (jobq_axi_desc_hi_i),
      .jobq_axi_enc_lo_busy_i    (jobq_axi_enc_lo_busy_i),
      .axi_client_rd_beat_valid_o(axi_client_rd_beat_valid_o),
      .client_axi_rd_beat_ready_i(client_axi_rd_beat_ready_i),
      .axi_client_rd_beat_o      (axi_client_rd_beat_o),
      .m_axi_arid_o              (m_axi_arid_o),
      .m_axi_araddr_o            (m_axi_araddr_o),
      .m_axi_arlen_o             (m_axi_arlen_o),
      .m_axi_arsize_o            (m_axi_arsize_o),
      .m_axi_arburst_o           (m_axi_arburst_o),
      .m_axi_arvalid_o           (m_axi_arvalid_o),
      .m_axi_arready_i           (m_axi_arready_i),
      .m_axi_rid_i               (m_axi_rid_i),
      .m_axi_rdata_i             (m_axi_rdata_i),
      .m_axi_rresp_i             (m_axi_rresp_i),
      .m_axi_rlast_i             (m_axi_rlast_i),
      .m_axi_rvalid_i            (m_axi_rvalid_i),
      .m_axi_rready_o            (m_axi_rready_o),
      .axi_jobq_rd_err_valid_o   (axi_jobq_rd_err_valid_o),
      .axi_jobq_rd_err_client_o  (axi_jobq_rd_err_client_o),
      .axi_jobq_rd_err_addr_o    (axi_jobq_rd_err_addr_o),
      .axi_jobq_rd_err_tag_o     (axi_jobq_rd_err_tag_o)
  );

  dlp_axi_wr u_wr (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .client_axi_wr_cmd_valid_i (client_axi_wr_cmd_valid_i),
      .axi_client_wr_cmd_ready_o (axi_client_wr_cmd_ready_o),
      .client_axi_wr_cmd_i       (client_axi_wr_cmd_i),
      .jobq_axi_rec_hi_i         (jobq_axi_rec_hi_i),
      .client_axi_wr_beat_valid_i(client_axi_wr_beat_valid_i),
      .axi_client_wr_beat_ready_o(axi_client_wr_beat_ready_o),
      .client_axi_wr_beat_i      (client_axi_wr_beat_i),
      .resp_wr_client_full_i     (resp_wr_client_full),
      .wr_resp_issue_valid_o     (wr_resp_issue_valid),
      .wr_resp_issue_client_o    (wr_resp_issue_client),
      .wr_resp_issue_cmd_o       (wr_resp_issue_cmd),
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
      .m_axi_wready_i            (m_axi_wready_i)
  );

  dlp_axi_resp u_resp (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .wr_resp_issue_valid_i     (wr_resp_issue_valid),
      .wr_resp_issue_client_i    (wr_resp_issue_client),
      .wr_resp_issue_cmd_i       (wr_resp_issue_cmd),
      .resp_wr_client_full_o     (resp_wr_client_full),
      .m_axi_bid_i               (m_axi_bid_i),
      .m_axi_bresp_i             (m_axi_bresp_i),
      .m_axi_bvalid_i            (m_axi_bvalid_i),
      .m_axi_bready_o            (m_axi_bready_o),
      .axi_client_wr_resp_valid_o(axi_client_wr_resp_valid_o),
      .axi_client_wr_resp_err_o  (axi_client_wr_resp_err_o),
      .harq_axi_wb_open_i        (harq_axi_wb_open_i),
      .harq_axi_wb_job_i         (harq_axi_wb_job_i),
      .axi_jobq_wr_idle_o        (axi_jobq_wr_idle_o),
      .axi_jobq_wr_err_valid_o   (axi_jobq_wr_err_valid_o),
      .axi_jobq_wr_err_client_o  (axi_jobq_wr_err_client_o),
      .axi_jobq_wr_err_job_o     (axi_jobq_wr_err_job_o),
      .axi_jobq_wr_err_addr_o    (axi_jobq_wr_err_addr_o)
  );

endmodule
