module dlp_harq_chk
  import dlp_pkg::*;
#(
    parameter int unsigned WR_DEPTH = 32,
    parameter int unsigned ROWS_W   = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [1:0]                rrec_harq_wr_start_i,
    input logic         [1:0][   ROWS_W-1:0] rrec_harq_wr_beats_i,
    input logic         [1:0][JOB_IDX_W-1:0] rrec_harq_wr_job_i,
    input logic         [1:0]                rrec_harq_wr_push_i,
    input logic         [1:0]                harq_rrec_wr_free_o,
    input logic         [1:0]                harq_order_wr_done_o,
    input logic         [1:0]                harq_axi_wr_cmd_valid_o,
    input logic         [1:0]                harq_axi_wr_cmd_ready_i,
    input dlp_wr_cmd_t  [1:0]                harq_axi_wr_cmd_o,
    input logic         [1:0]                harq_axi_wr_beat_valid_o,
    input logic         [1:0]                harq_axi_wr_beat_ready_i,
    input dlp_wr_beat_t [1:0]                harq_axi_wr_beat_o,
    input logic         [1:0]                axi_harq_wr_resp_valid_i,
    input logic         [1:0]                harq_axi_wb_open_o,
    input logic         [1:0][JOB_IDX_W-1:0] harq_axi_wb_job_o
);

  localparam int unsigned COUNT_W = 16;

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio
    logic in_burst_q;
    logic [COUNT_W-1:0] outstanding_q;
    logic [COUNT_W-1:0] buffered_q;
    logic [COUNT_W-1:0] open_q;
    logic cmd_fire;
    logic beat_fire;

    assign cmd_fire  = harq_axi_wr_cmd_valid_o[prio] && harq_axi_wr_cmd_ready_i[prio];
    assign beat_fire = harq_axi_wr_beat_valid_o[prio] && harq_axi_wr_beat_ready_i[prio];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_burst_q <= 1'b0;
        outstanding_q <= '0;
        buffered_q <= '0;
        open_q <= '0;
      end else begin
        if (beat_fire) begin
          in_burst_q <= !harq_axi_wr_beat_o[prio].last;
        end
        outstanding_q <= outstanding_q + COUNT_W'(cmd_fire)
            - COUNT_W'(axi_harq_wr_resp_valid_i[prio]);
        buffered_q <= buffered_q + COUNT_W'(rrec_harq_wr_push_i[prio]) - COUNT_W'(beat_fire);
        open_q <= open_q + COUNT_W'(rrec_harq_wr_start_i[prio])
            - COUNT_W'(harq_order_wr_done_o[prio]);
      end
    end

    // bursts without gaps
    a_wr_no_bubble :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_burst_q |-> harq_axi_wr_beat_valid_o[prio]);

    // every response belongs to a command
    a_resp_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        axi_harq_wr_resp_valid_i[prio] |-> (outstanding_q != '0) || cmd_fire);

    // each write-back ends exactly once, at a response, and none is left open once every burst
    // has its response
    a_done_on_resp :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        harq_order_wr_done_o[prio] |-> axi_harq_wr_resp_valid_i[prio] && (open_q != '0));

    a_done_all :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (outstanding_q == '0) && harq_rrec_wr_free_o[prio] && !rrec_harq_wr_start_i[prio]
        |-> open_q == '0);

    a_write_start_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rrec_harq_wr_start_i[prio] |-> (buffered_q == '0) && !in_burst_q);

    // the write-back buffer never overflows
    a_buffer_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) buffered_q <= COUNT_W'(WR_DEPTH));

    // beats not yet under an issued AW
    logic [ROWS_W-1:0] unissued_q;
    logic [JOB_IDX_W-1:0] wb_job_q;
    logic cmd_fire_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_fire_q <= 1'b0;
      end else begin
        cmd_fire_q <= cmd_fire;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unissued_q <= '0;
        wb_job_q   <= '0;
      end else if (rrec_harq_wr_start_i[prio]) begin
        unissued_q <= rrec_harq_wr_beats_i[prio];
        wb_job_q   <= rrec_harq_wr_job_i[prio];
      end else if (cmd_fire) begin
        unissued_q <= unissued_q - ROWS_W'(harq_axi_wr_cmd_o[prio].len) - 1'b1;
      end
    end

    a_cmd_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_fire |-> ROWS_W'(harq_axi_wr_cmd_o[prio].len) < unissued_q
        && harq_axi_wr_cmd_o[prio].job == wb_job_q);

    // The job stays busy in dlp_axi until every burst of its write-back is counted there, which
    // happens in the cycle after its AW grant.
    a_wb_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unissued_q != '0 |-> harq_axi_wb_open_o[prio] && harq_axi_wb_job_o[prio] == wb_job_q);
    a_wb_open_handoff :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_fire_q |-> harq_axi_wb_open_o[prio] && harq_axi_wb_job_o[prio] == wb_job_q);
  end

endmodule

bind dlp_harq dlp_harq_chk #(
    .WR_DEPTH(WR_DEPTH),
    .ROWS_W  (ROWS_W)
) u_harq_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .rrec_harq_wr_start_i    (rrec_harq_wr_start_i),
    .rrec_harq_wr_beats_i    (rrec_harq_wr_beats_i),
    .rrec_harq_wr_job_i      (rrec_harq_wr_job_i),
    .rrec_harq_wr_push_i     (rrec_harq_wr_push_i),
    .harq_rrec_wr_free_o     (harq_rrec_wr_free_o),
    .harq_order_wr_done_o    (harq_order_wr_done_o),
    .harq_axi_wr_cmd_valid_o (harq_axi_wr_cmd_valid_o),
    .harq_axi_wr_cmd_ready_i (harq_axi_wr_cmd_ready_i),
    .harq_axi_wr_cmd_o       (harq_axi_wr_cmd_o),
    .harq_axi_wr_beat_valid_o(harq_axi_wr_beat_valid_o),
    .harq_axi_wr_beat_ready_i(harq_axi_wr_beat_ready_i),
    .harq_axi_wr_beat_o      (harq_axi_wr_beat_o),
    .axi_harq_wr_resp_valid_i(axi_harq_wr_resp_valid_i),
    .harq_axi_wb_open_o      (harq_axi_wb_open_o),
    .harq_axi_wb_job_o       (harq_axi_wb_job_o)
);

bind dlp_harq dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_rd_cmd_t))
) u_rd_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (harq_axi_rd_cmd_valid_o),
    .ready_i  (harq_axi_rd_cmd_ready_i),
    .payload_i(harq_axi_rd_cmd_o)
);

bind dlp_harq dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_wr_cmd_t))
) u_wr_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (harq_axi_wr_cmd_valid_o),
    .ready_i  (harq_axi_wr_cmd_ready_i),
    .payload_i(harq_axi_wr_cmd_o)
);

bind dlp_harq dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_wr_beat_t))
) u_wr_beat_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (harq_axi_wr_beat_valid_o),
    .ready_i  (harq_axi_wr_beat_ready_i),
    .payload_i(harq_axi_wr_beat_o)
);
