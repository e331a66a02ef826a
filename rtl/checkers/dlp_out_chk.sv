module dlp_out_chk #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned BEAT_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   [1:0] core_out_done_valid_i,
    input logic                   [1:0] core_out_done_ready_o,
    input dlp_pkg::dlp_dec_done_t [1:0] core_out_done_i,

    input logic                          out_core_rd_valid_o,
    input logic [   dlp_pkg::BANK_W-1:0] out_core_rd_bank_o,
    input logic [    dlp_pkg::COL_W-1:0] out_core_rd_col_o,
    input logic [dlp_pkg::SEG_IDX_W-1:0] out_core_rd_segment_o,
    input logic                          core_out_rd_valid_i,
    input logic [             LANES-1:0] core_out_rd_data_i,

    input logic                       out_core_release_valid_o,
    input logic [dlp_pkg::BANK_W-1:0] out_core_release_bank_o,

    input logic                  [1:0] out_axi_wr_cmd_valid_o,
    input logic                  [1:0] out_axi_wr_cmd_ready_i,
    input dlp_pkg::dlp_wr_cmd_t  [1:0] out_axi_wr_cmd_o,
    input logic                  [1:0] out_axi_wr_beat_valid_o,
    input logic                  [1:0] out_axi_wr_beat_ready_i,
    input dlp_pkg::dlp_wr_beat_t [1:0] out_axi_wr_beat_o,
    input logic                  [1:0] axi_out_wr_resp_valid_i,
    input logic                  [1:0] axi_out_wr_resp_err_i,

    input logic                  [1:0] out_jobq_cb_done_valid_o,
    input dlp_pkg::dlp_cb_done_t [1:0] out_jobq_cb_done_o,

    input logic                   [1:0][$clog2(BEAT_DEPTH + 2)-1:0] ring_reserved_i,
    input logic                   [1:0][$clog2(BEAT_DEPTH + 2)-1:0] ring_beat_count_i,
    input logic                   [1:0][$clog2(BEAT_DEPTH + 2)-1:0] ring_cmd_count_i,
    input logic                                                     active_prio_i,
    input dlp_pkg::dlp_dec_done_t                                   active_cb_i
);

  import dlp_pkg::*;

  localparam int unsigned PENDING_MAX = 32;
  localparam int unsigned COUNT_W = $clog2(BEAT_DEPTH + 2);

  // readout returns exactly two cycles after the request
  logic [1:0] rd_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_history_q <= '0;
    end else begin
      rd_history_q <= {rd_history_q[0], out_core_rd_valid_o};
    end
  end

  a_rd_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_out_rd_valid_i == rd_history_q[1]);

  a_rd_info_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_core_rd_valid_o |-> out_core_rd_col_o < bg_sys_cols(
      active_cb_i.task_info.bg
  ));

  a_rd_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_core_rd_valid_o |-> out_core_rd_bank_o == active_cb_i.res.bank);

  a_rd_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_core_rd_valid_o |-> out_core_rd_segment_o == active_cb_i.res.segment);

  a_release_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_core_release_valid_o |-> out_core_release_bank_o == active_cb_i.res.bank);

  // a bank is released only by the last member of its pack
  a_release_pack_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_core_release_valid_o |-> active_cb_i.res.pack_last);

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        core_out_done_ready_o,
        out_core_rd_valid_o,
        out_core_release_valid_o,
        out_axi_wr_cmd_valid_o,
        out_axi_wr_beat_valid_o,
        out_jobq_cb_done_valid_o
      }
  ));

  for (genvar prio = 0; prio < 2; prio++) begin : g_ring
    // intake
    a_done_in_prio :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_out_done_valid_i[prio] |-> core_out_done_i[prio].task_info.prio == prio[0]);

    // members of a pack, in segment order within one normal bank
    dlp_dec_done_t done_item;
    logic done_take;
    logic open_q;
    logic [BANK_W-1:0] open_bank_q;
    logic [SEG_IDX_W-1:0] next_segment_q;

    assign done_item = core_out_done_i[prio];
    assign done_take = core_out_done_valid_i[prio] && core_out_done_ready_o[prio];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= 1'b0;
        open_bank_q <= '0;
        next_segment_q <= '0;
      end else if (done_take) begin
        open_q <= !done_item.res.pack_last;
        open_bank_q <= done_item.res.bank;
        next_segment_q <= done_item.res.segment + 1'b1;
      end
    end

    a_member_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_out_done_valid_i[prio] |-> done_item.res.segment == (open_q ? next_segment_q : '0)
        && (!open_q || done_item.res.bank == open_bank_q));

    a_member_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_out_done_valid_i[prio] && done_item.res.segment != '0
        |-> done_item.res.bank != BANK_H && done_item.task_info.c == CB_W'(1)
        && done_item.task_info.z <= Z_W'(PACK_Z_MAX)
        && (int'(done_item.res.segment) + 1) * int'(done_item.task_info.z) <= int'(LANES));

    a_member_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_out_done_valid_i[prio] |-> (done_item.res.bank == BANK_H) == (prio == PRIO_HI));

    a_member_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_out_done_valid_i[prio] && (done_item.res.bank == BANK_H
        || done_item.res.segment == SEG_IDX_W'(SEGMENTS_MAX - 1)) |-> done_item.res.pack_last);

    c_member_taken :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        done_take && done_item.res.segment != '0);

    // write client
    a_cmd_in_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_axi_wr_cmd_valid_o[prio] |-> out_axi_wr_cmd_o[prio].addr[5:0] == '0
        && ({1'b0, out_axi_wr_cmd_o[prio].addr[8:6]} + {1'b0, out_axi_wr_cmd_o[prio].len})
        < 4'd8);

    a_beat_strobe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_axi_wr_beat_valid_o[prio] |-> out_axi_wr_beat_o[prio].strb != '0);

    // burst lengths seen on the beat side match the commands
    logic [PENDING_MAX-1:0][BEAT_LEN_W-1:0] len_queue_q;
    logic [$clog2(PENDING_MAX+1)-1:0] len_count_q;
    logic [BEAT_LEN_W-1:0] beat_index_q;
    logic cmd_take;
    logic beat_take;
    logic burst_done;

    assign cmd_take   = out_axi_wr_cmd_valid_o[prio] && out_axi_wr_cmd_ready_i[prio];
    assign beat_take  = out_axi_wr_beat_valid_o[prio] && out_axi_wr_beat_ready_i[prio];
    assign burst_done = beat_take && out_axi_wr_beat_o[prio].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_queue_q  <= '0;
        len_count_q  <= '0;
        beat_index_q <= '0;
      end else begin
        if (beat_take) begin
          beat_index_q <= out_axi_wr_beat_o[prio].last ? '0 : beat_index_q + 1'b1;
        end
        if (burst_done) begin
          len_queue_q <= len_queue_q >> BEAT_LEN_W;
        end
        if (cmd_take) begin
          len_queue_q[len_count_q-(burst_done?1 : 0)] <= out_axi_wr_cmd_o[prio].len;
        end
        if (cmd_take != burst_done) begin
          len_count_q <= cmd_take ? len_count_q + 1'b1 : len_count_q - 1'b1;
        end
      end
    end

    a_beat_after_cmd :
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> len_count_q != '0);

    a_beat_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat_take && len_count_q != '0
        |-> out_axi_wr_beat_o[prio].last == (beat_index_q == len_queue_q[0]));

    // queues never overflow
    a_reserved_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_reserved_i[prio] <= COUNT_W'(BEAT_DEPTH));

    a_beat_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_beat_count_i[prio] <= ring_reserved_i[prio]);

    a_cmd_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_cmd_count_i[prio] <= COUNT_W'(BEAT_DEPTH + 1));

    // completion
    a_cb_done_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_jobq_cb_done_valid_o[prio] |-> out_jobq_cb_done_o[prio].prio == prio[0]
        && out_jobq_cb_done_o[prio].rec.done
        && out_jobq_cb_done_o[prio].rec.iterations <= out_jobq_cb_done_o[prio].rec.cap);

    c_cmd_stall :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        out_axi_wr_cmd_valid_o[prio] && !out_axi_wr_cmd_ready_i[prio]);

    c_full_burst :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        cmd_take && out_axi_wr_cmd_o[prio].len == 3'd7);
  end

  c_member_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      out_core_rd_valid_o && !active_cb_i.res.pack_last);

  c_both_offered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &core_out_done_valid_i);

  c_reservation_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ring_reserved_i[active_prio_i] == COUNT_W'(BEAT_DEPTH));

  logic unused_inputs;
  assign unused_inputs = ^{core_out_rd_data_i, axi_out_wr_resp_valid_i, axi_out_wr_resp_err_i};

endmodule

bind dlp_out dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_wr_cmd_t))
) u_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_axi_wr_cmd_valid_o),
    .ready_i  (out_axi_wr_cmd_ready_i),
    .payload_i(out_axi_wr_cmd_o)
);

bind dlp_out dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_wr_beat_t))
) u_beat_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_axi_wr_beat_valid_o),
    .ready_i  (out_axi_wr_beat_ready_i),
    .payload_i(out_axi_wr_beat_o)
);

bind dlp_out dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_cb_done_t))
) u_cb_done_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_jobq_cb_done_valid_o),
    .ready_i  (out_jobq_cb_done_ready_i),
    .payload_i(out_jobq_cb_done_o)
);
