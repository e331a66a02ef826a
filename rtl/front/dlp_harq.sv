module dlp_harq
  import dlp_pkg::*;
#(
    parameter int unsigned ROWS_W = 9,
    parameter int unsigned WR_DEPTH = 32,
    parameter int unsigned WB_DEPTH = 8,
    localparam int unsigned LEN_W = $clog2(FE_LANES) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // HARQ base reads
    input  logic        [1:0]                 rrec_harq_rd_start_i,
    input  logic        [1:0][AXI_ADDR_W-1:0] rrec_harq_rd_addr_i,
    input  logic        [1:0][    ROWS_W-1:0] rrec_harq_rd_beats_i,
    input  dlp_rd_tag_t [1:0]                 rrec_harq_rd_tag_i,
    input  logic        [1:0]                 rrec_harq_rd_issue_en_i,
    output logic        [1:0]                 harq_rrec_rd_issued_o,
    output logic        [1:0]                 harq_rrec_rd_load_o,
    output logic        [1:0]                 harq_axi_rd_cmd_valid_o,
    input  logic        [1:0]                 harq_axi_rd_cmd_ready_i,
    output dlp_rd_cmd_t [1:0]                 harq_axi_rd_cmd_o,

    // write-back
    input  logic [         1:0]                 rrec_harq_wr_start_i,
    input  logic [         1:0][AXI_ADDR_W-1:0] rrec_harq_wr_addr_i,
    input  logic [         1:0][    ROWS_W-1:0] rrec_harq_wr_beats_i,
    input  logic [         1:0][     LEN_W-1:0] rrec_harq_wr_tail_i,
    input  logic [         1:0][ JOB_IDX_W-1:0] rrec_harq_wr_job_i,
    input  logic [         1:0]                 rrec_harq_wr_push_i,
    input  logic [FE_LANES-1:0][     LLR_W-1:0] rrec_harq_wr_data_i,
    output logic [         1:0]                 harq_rrec_wr_space_o,
    output logic [         1:0]                 harq_rrec_wr_free_o,
    output logic [         1:0]                 harq_order_wr_done_o,

    output logic         [1:0] harq_axi_wr_cmd_valid_o,
    input  logic         [1:0] harq_axi_wr_cmd_ready_i,
    output dlp_wr_cmd_t  [1:0] harq_axi_wr_cmd_o,
    output logic         [1:0] harq_axi_wr_beat_valid_o,
    input  logic         [1:0] harq_axi_wr_beat_ready_i,
    output dlp_wr_beat_t [1:0] harq_axi_wr_beat_o,
    input  logic         [1:0] axi_harq_wr_resp_valid_i,
    input  logic         [1:0] axi_harq_wr_resp_err_i,

    // write-back with AWs still to issue, and its job
    output logic [1:0] harq_axi_wb_open_o,
    output logic [1:0][JOB_IDX_W-1:0] harq_axi_wb_job_o
);

  localparam int unsigned BURST_W = $clog2(BURST_BEATS_MAX) + 1;
  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_STRB_W);
  localparam int unsigned FIFO_COUNT_W = $clog2(WR_DEPTH + 4);
  localparam int unsigned CLAIM_W = FIFO_COUNT_W + 1;
  localparam int unsigned PUSH_AHEAD = 3;

  function automatic logic [BURST_W-1:0] burst_beats(input logic [BEAT_LEN_W-1:0] beat,
                                                     input logic [ROWS_W-1:0] left);
    logic [BURST_W-1:0] room;
    room = BURST_W'(BURST_BEATS_MAX) - BURST_W'(beat);
    return (left < ROWS_W'(room)) ? BURST_W'(left) : room;
  endfunction

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio

    // base reads
    logic rd_busy;
    logic [AXI_ADDR_W-1:0] unused_rd_addr;

    dlp_rdgen #(
        .BEATS_W(ROWS_W)
    ) u_rdgen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (rrec_harq_rd_start_i[prio]),
        .start_addr_i (rrec_harq_rd_addr_i[prio]),
        .start_beats_i(rrec_harq_rd_beats_i[prio]),
        .tag_i        (rrec_harq_rd_tag_i[prio]),
        .issue_en_i   (rrec_harq_rd_issue_en_i[prio]),
        .busy_o       (rd_busy),
        .load_o       (harq_rrec_rd_load_o[prio]),
        .next_addr_o  (unused_rd_addr),
        .cmd_valid_o  (harq_axi_rd_cmd_valid_o[prio]),
        .cmd_ready_i  (harq_axi_rd_cmd_ready_i[prio]),
        .cmd_o        (harq_axi_rd_cmd_o[prio])
    );

    assign harq_rrec_rd_issued_o[prio] = !rd_busy;

    // write-back buffer
    logic fifo_valid;
    logic fifo_ready;
    logic [FE_LANES-1:0][LLR_W-1:0] fifo_data;
    logic [FIFO_COUNT_W-1:0] fifo_count;

    dlp_rrec_ram_fifo #(
        .WIDTH(FE_LANES * LLR_W),
        .DEPTH(WR_DEPTH)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (rrec_harq_wr_push_i[prio]),
        .push_data_i(rrec_harq_wr_data_i),
        .out_valid_o(fifo_valid),
        .out_ready_i(fifo_ready),
        .out_data_o (fifo_data),
        .count_o    (fifo_count)
    );

    assign harq_rrec_wr_space_o[prio] = (32'(fifo_count) + PUSH_AHEAD) <= WR_DEPTH;

    // commands, each offered once its whole burst is buffered
    logic [AXI_ADDR_W-1:0] cmd_addr_q;
    logic [ROWS_W-1:0] cmd_left_q;
    logic [CLAIM_W-1:0] unclaimed_q;
    logic cmd_valid;
    logic queue_full;
    logic [JOB_IDX_W-1:0] job_q;
    logic [LEN_W-1:0] tail_q;
    logic [BURST_W-1:0] cmd_beats;
    logic cmd_load;
    logic cmd_fire;
    dlp_wr_cmd_t cmd_new;

    // Commands pass a two-entry queue like the read commands. The AW grant only moves queue
    // entries and counts, so it stays off the address adder and the claim subtractor.
    assign cmd_beats = burst_beats(cmd_addr_q[BEAT_BYTES_W+:BEAT_LEN_W], cmd_left_q);
    assign cmd_load = (cmd_left_q != '0) && (unclaimed_q >= CLAIM_W'(cmd_beats)) && !queue_full;
    assign cmd_fire = cmd_valid && harq_axi_wr_cmd_ready_i[prio];
    assign cmd_new.addr = cmd_addr_q;
    assign cmd_new.len = BEAT_LEN_W'(cmd_beats - 1'b1);
    assign cmd_new.job = job_q;

    // data beats, sent after their command was taken
    logic [AXI_ADDR_W-1:0] w_addr_q;
    logic [ROWS_W-1:0] w_left_q;
    logic [BURST_W-1:0] w_beat_q;
    logic [BURST_W-1:0] w_bursts_q;
    logic [BURST_W-1:0] w_beats;
    logic w_last;
    logic w_fire;

    assign w_beats = BURST_W'(BURST_BEATS_MAX) - BURST_W'(w_addr_q[BEAT_BYTES_W+:BEAT_LEN_W]);
    assign w_last = (w_beat_q == w_beats - 1'b1) || (w_left_q == ROWS_W'(1));
    assign harq_axi_wr_beat_valid_o[prio] = fifo_valid && (w_bursts_q != '0);
    assign w_fire = harq_axi_wr_beat_valid_o[prio] && harq_axi_wr_beat_ready_i[prio];
    assign fifo_ready = (w_bursts_q != '0) && harq_axi_wr_beat_ready_i[prio];

    always_comb begin
      harq_axi_wr_beat_o[prio].data = fifo_data;
      harq_axi_wr_beat_o[prio].last = w_last;
      if (w_left_q == ROWS_W'(1)) begin
        harq_axi_wr_beat_o[prio].strb = AXI_STRB_W'({AXI_STRB_W{1'b1}} >> (LEN_W'(FE_LANES) - tail_q));
      end else begin
        harq_axi_wr_beat_o[prio].strb = '1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_addr_q <= '0;
        cmd_left_q <= '0;
        unclaimed_q <= '0;
        job_q <= '0;
        tail_q <= '0;
        w_addr_q <= '0;
        w_left_q <= '0;
        w_beat_q <= '0;
        w_bursts_q <= '0;
      end else begin
        if (rrec_harq_wr_start_i[prio]) begin
          cmd_addr_q <= rrec_harq_wr_addr_i[prio];
          cmd_left_q <= rrec_harq_wr_beats_i[prio];
          w_addr_q <= rrec_harq_wr_addr_i[prio];
          w_left_q <= rrec_harq_wr_beats_i[prio];
          w_beat_q <= '0;
          job_q <= rrec_harq_wr_job_i[prio];
          tail_q <= rrec_harq_wr_tail_i[prio];
        end else begin
          if (cmd_load) begin
            cmd_addr_q <= cmd_addr_q + (AXI_ADDR_W'(cmd_beats) << BEAT_BYTES_W);
            cmd_left_q <= cmd_left_q - ROWS_W'(cmd_beats);
          end
          if (w_fire) begin
            w_left_q <= w_left_q - 1'b1;
            if (w_last) begin
              w_beat_q <= '0;
              w_addr_q <= w_addr_q + (AXI_ADDR_W'(w_beats) << BEAT_BYTES_W);
            end else begin
              w_beat_q <= w_beat_q + 1'b1;
            end
          end
        end

        unclaimed_q <= unclaimed_q + CLAIM_W'(rrec_harq_wr_push_i[prio])
            - (cmd_load ? CLAIM_W'(cmd_beats) : '0);

        w_bursts_q <= w_bursts_q + BURST_W'(cmd_fire) - BURST_W'(w_fire && w_last);
      end
    end

    dlp_cmd_queue #(
        .cmd_t(dlp_wr_cmd_t)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (cmd_load),
        .cmd_i  (cmd_new),
        .full_o (queue_full),
        .valid_o(cmd_valid),
        .ready_i(harq_axi_wr_cmd_ready_i[prio]),
        .cmd_o  (harq_axi_wr_cmd_o[prio])
    );

    assign harq_axi_wr_cmd_valid_o[prio] = cmd_valid;
    assign harq_rrec_wr_free_o[prio] = (cmd_left_q == '0) && !cmd_valid && (w_left_q == '0);

    // The code block can report its done before the last AWs of its write-back are issued,
    // while dlp_axi counts a burst only from its AW. The flag keeps the job busy until then.
    logic wb_open_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_open_q <= 1'b0;
      end else begin
        wb_open_q <= rrec_harq_wr_start_i[prio] || (cmd_left_q != '0) || cmd_valid;
      end
    end

    assign harq_axi_wb_open_o[prio] = wb_open_q;
    assign harq_axi_wb_job_o[prio]  = job_q;

    // last response of each write-back
    logic wb_closed;
    logic [ROWS_W-1:0] wb_bursts_q;
    logic [ROWS_W-1:0] resp_bursts_q;
    logic end_valid;
    logic [ROWS_W-1:0] end_bursts;
    logic [$clog2(WB_DEPTH + 2)-1:0] unused_end_count;

    // Responses return in burst order, so each write-back is closed by its burst count. The
    // count enters the queue as the last burst is loaded, long before that burst can respond.
    assign wb_closed = cmd_load && (cmd_left_q == ROWS_W'(cmd_beats));
    assign harq_order_wr_done_o[prio] = axi_harq_wr_resp_valid_i[prio] && end_valid
        && (resp_bursts_q + 1'b1 == end_bursts);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_bursts_q   <= '0;
        resp_bursts_q <= '0;
      end else begin
        if (rrec_harq_wr_start_i[prio] || wb_closed) begin
          wb_bursts_q <= '0;
        end else if (cmd_load) begin
          wb_bursts_q <= wb_bursts_q + 1'b1;
        end
        if (harq_order_wr_done_o[prio]) begin
          resp_bursts_q <= '0;
        end else if (axi_harq_wr_resp_valid_i[prio]) begin
          resp_bursts_q <= resp_bursts_q + 1'b1;
        end
      end
    end

    dlp_fifo #(
        .WIDTH(ROWS_W),
        .DEPTH(WB_DEPTH)
    ) u_end_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wb_closed),
        .in_data_i  (wb_bursts_q + 1'b1),
        .out_valid_o(end_valid),
        .out_ready_i(harq_order_wr_done_o[prio]),
        .out_data_o (end_bursts),
        .out_count_o(unused_end_count)
    );
  end

  // write errors reach the job through the AXI unit
  logic unused_resp_err;
  assign unused_resp_err = ^axi_harq_wr_resp_err_i;

endmodule
