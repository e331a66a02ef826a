module dlp_axi_resp
  import dlp_pkg::*;
#(
    localparam int unsigned CLIENT_W = $clog2(WR_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         wr_resp_issue_valid_i,
    input  logic        [  CLIENT_W-1:0] wr_resp_issue_client_i,
    input  dlp_wr_cmd_t                  wr_resp_issue_cmd_i,
    output logic        [WR_CLIENTS-1:0] resp_wr_client_full_o,

    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

    output logic [WR_CLIENTS-1:0] axi_client_wr_resp_valid_o,
    output logic [WR_CLIENTS-1:0] axi_client_wr_resp_err_o,

    input logic [1:0] harq_axi_wb_open_i,
    input logic [1:0][JOB_IDX_W-1:0] harq_axi_wb_job_i,

    output logic [1:0][JOBS_LO-1:0] axi_jobq_wr_idle_o,
    output logic axi_jobq_wr_err_valid_o,
    output logic [CLIENT_W-1:0] axi_jobq_wr_err_client_o,
    output logic [JOB_IDX_W-1:0] axi_jobq_wr_err_job_o,
    output logic [AXI_ADDR_W-1:0] axi_jobq_wr_err_addr_o
);

  localparam int unsigned OUTSTANDING = 16;
  localparam int unsigned ENTRY_W = $clog2(OUTSTANDING);
  localparam int unsigned TABLE_DEPTH = (2 ** CLIENT_W) * OUTSTANDING;
  localparam int unsigned TABLE_W = AXI_ADDR_W + JOB_IDX_W;
  localparam int unsigned PENDING_W = 7;

  typedef logic [ENTRY_W:0] entry_ptr_t;

  logic [WR_CLIENTS-1:0] client_counted;
  logic [WR_CLIENTS-1:0] client_hi;

  always_comb begin
    client_counted = '1;
    client_counted[WR_REC] = 1'b0;
    client_counted[WR_ENC_LO] = 1'b0;
    client_counted[WR_ENC_HI] = 1'b0;
    client_hi = '0;
    client_hi[WR_HARQ_HI] = 1'b1;
    client_hi[WR_OUT_HI] = 1'b1;
    client_hi[WR_ENC_HI] = 1'b1;
  end

  // outstanding bursts per client
  entry_ptr_t [WR_CLIENTS-1:0] issue_ptr_q;
  entry_ptr_t [WR_CLIENTS-1:0] resp_ptr_q;

  always_comb begin
    for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
      resp_wr_client_full_o[client] =
          (issue_ptr_q[client] - resp_ptr_q[client]) == entry_ptr_t'(OUTSTANDING);
    end
  end

  // B capture
  logic bready_q;
  logic [BEAT_LEN_W:0] resp_unused;
  logic [CLIENT_W-1:0] b_client;
  logic b_known;
  logic b_valid_s1;
  logic [CLIENT_W-1:0] b_client_s1;
  logic b_err_s1;
  logic [TABLE_W-1:0] table_rd_data;
  logic [JOB_IDX_W-1:0] b_job_s1;
  logic [AXI_ADDR_W-1:0] b_addr_s1;

  assign resp_unused = {m_axi_bresp_i[0], wr_resp_issue_cmd_i.len};
  assign b_client = m_axi_bid_i[CLIENT_W-1:0];
  assign b_known = m_axi_bvalid_i && bready_q && (m_axi_bid_i < AXI_ID_W'(WR_CLIENTS))
      && (issue_ptr_q[b_client] != resp_ptr_q[b_client]);
  assign m_axi_bready_o = bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      b_valid_s1 <= 1'b0;
      b_client_s1 <= '0;
      b_err_s1 <= 1'b0;
      issue_ptr_q <= '0;
      resp_ptr_q <= '0;
    end else begin
      bready_q   <= 1'b1;
      b_valid_s1 <= b_known;
      if (b_known) begin
        b_client_s1 <= b_client;
        b_err_s1 <= m_axi_bresp_i[1];
      end
      for (int unsigned client = 0; client < WR_CLIENTS; client++) begin
        if (wr_resp_issue_valid_i && wr_resp_issue_client_i == CLIENT_W'(client)) begin
          issue_ptr_q[client] <= issue_ptr_q[client] + 1'b1;
        end
        if (b_known && b_client == CLIENT_W'(client)) begin
          resp_ptr_q[client] <= resp_ptr_q[client] + 1'b1;
        end
      end
    end
  end

  dlp_ram_1r1w #(
      .WIDTH(TABLE_W),
      .DEPTH(TABLE_DEPTH)
  ) u_table_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_resp_issue_valid_i),
      .wr_addr_i({wr_resp_issue_client_i, issue_ptr_q[wr_resp_issue_client_i][ENTRY_W-1:0]}),
      .wr_data_i({wr_resp_issue_cmd_i.addr, wr_resp_issue_cmd_i.job}),
      .rd_en_i  (b_known),
      .rd_addr_i({b_client, resp_ptr_q[b_client][ENTRY_W-1:0]}),
      .rd_data_o(table_rd_data)
  );

  assign b_addr_s1 = table_rd_data[TABLE_W-1:JOB_IDX_W];
  assign b_job_s1  = table_rd_data[JOB_IDX_W-1:0];

  // routing back to the client
  always_comb begin
    axi_client_wr_resp_valid_o = '0;
    axi_client_wr_resp_valid_o[b_client_s1] = b_valid_s1;
  end

  assign axi_client_wr_resp_err_o = {WR_CLIENTS{b_err_s1}};

  assign axi_jobq_wr_err_valid_o = b_valid_s1 && b_err_s1;
  assign axi_jobq_wr_err_client_o = b_client_s1;
  assign axi_jobq_wr_err_job_o = b_job_s1;
  assign axi_jobq_wr_err_addr_o = b_addr_s1;

  // data writes per job, by ring and job index
  logic issue_counted;
  logic issue_hi;
  logic resp_counted;
  logic resp_hi;
  logic [JOBS_LO-1:0][PENDING_W-1:0] pending_lo_q;
  logic [JOBS_HI-1:0][PENDING_W-1:0] pending_hi_q;

  assign issue_counted = wr_resp_issue_valid_i && client_counted[wr_resp_issue_client_i];
  assign issue_hi = client_hi[wr_resp_issue_client_i];
  assign resp_counted = b_valid_s1 && client_counted[b_client_s1];
  assign resp_hi = client_hi[b_client_s1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_lo_q <= '0;
      pending_hi_q <= '0;
    end else begin
      for (int unsigned job = 0; job < JOBS_LO; job++) begin
        logic inc;
        logic dec;
        inc = issue_counted && !issue_hi && wr_resp_issue_cmd_i.job == JOB_IDX_W'(job);
        dec = resp_counted && !resp_hi && b_job_s1 == JOB_IDX_W'(job);
        if (inc != dec) begin
          pending_lo_q[job] <= inc ? pending_lo_q[job] + 1'b1 : pending_lo_q[job] - 1'b1;
        end
      end
      for (int unsigned job = 0; job < JOBS_HI; job++) begin
        logic inc;
        logic dec;
        inc = issue_counted && issue_hi && wr_resp_issue_cmd_i.job == JOB_IDX_W'(job);
        dec = resp_counted && resp_hi && b_job_s1 == JOB_IDX_W'(job);
        if (inc != dec) begin
          pending_hi_q[job] <= inc ? pending_hi_q[job] + 1'b1 : pending_hi_q[job] - 1'b1;
        end
      end
    end
  end

  // Bursts are counted from their AW, so a job also stays busy while a HARQ write-back of it
  // has AWs still to issue. The high ring's table is smaller, so its upper indices never have
  // writes.
  logic [1:0][JOBS_LO-1:0] wb_open;

  always_comb begin
    wb_open = '0;
    for (int unsigned prio = 0; prio < 2; prio++) begin
      wb_open[prio][harq_axi_wb_job_i[prio]] = harq_axi_wb_open_i[prio];
    end
  end

  always_comb begin
    axi_jobq_wr_idle_o = '1;
    for (int unsigned job = 0; job < JOBS_LO; job++) begin
      axi_jobq_wr_idle_o[PRIO_LO][job] = (pending_lo_q[job] == '0) && !wb_open[PRIO_LO][job];
    end
    for (int unsigned job = 0; job < JOBS_HI; job++) begin
      axi_jobq_wr_idle_o[PRIO_HI][job] = (pending_hi_q[job] == '0) && !wb_open[PRIO_HI][job];
    end
  end

endmodule
