module dlp_rrec_chk
  import dlp_pkg::*;
#(
    localparam int unsigned QM_MAX = 8,
    localparam int unsigned LEN_W  = $clog2(FE_LANES) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [1:0] jobq_rrec_task_valid_i,
    input logic         [1:0] jobq_rrec_task_ready_o,
    input logic         [1:0] rrec_axi_llr_cmd_valid_o,
    input logic         [1:0] axi_rrec_llr_beat_valid_i,
    input logic         [1:0] axi_rrec_llr_beat_ready_o,
    input logic         [1:0] axi_harq_rd_beat_valid_i,
    input logic         [1:0] rrec_core_task_valid_o,
    input dlp_cb_task_t [1:0] rrec_core_task_o,

    input logic [      1:0]                        ctx_loading,
    input logic [      1:0]                        ctx_fetch_run,
    input logic [      1:0]                        ctx_offer_valid,
    input logic [      1:0][ NCB_W-1:0]            ctx_ncb,
    input logic [      1:0][ NCB_W-1:0]            ctx_filler_start,
    input logic [      1:0][ NCB_W-1:0]            ctx_fillers,
    input logic [      1:0][ NCB_W-1:0]            ctx_free_length,
    input logic [      1:0][       3:0]            ctx_qm,
    input logic [      1:0]                        ctx_rows_load,
    input logic [      1:0][QM_MAX-1:0][NCB_W-1:0] ctx_row_pos,
    input logic [      1:0]                        acc_ctx_done,
    input logic [      1:0]                        fin_ctx_done,
    input logic                                    seg_acc_valid,
    input logic                                    seg_acc_prio,
    input logic [NCB_W-1:0]                        seg_acc_pos,
    input logic [LEN_W-1:0]                        seg_acc_len,
    input logic                                    fin_acc_rd_valid,
    input logic                                    fin_acc_rd_prio
);

  logic [NCB_W:0] seg_end;
  logic [NCB_W:0] fill_end;

  assign seg_end  = {1'b0, seg_acc_pos} + (NCB_W + 1)'(seg_acc_len);
  assign fill_end = {1'b0, ctx_filler_start[seg_acc_prio]} + {1'b0, ctx_fillers[seg_acc_prio]};

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio
    // data arrives only for a loading code block
    a_llr_beat_in_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        axi_rrec_llr_beat_valid_i[prio] && axi_rrec_llr_beat_ready_o[prio] |-> ctx_loading[prio]);

    a_harq_beat_in_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        axi_harq_rd_beat_valid_i[prio] |-> ctx_loading[prio] && !ctx_fetch_run[prio]);

    a_acc_done_in_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_ctx_done[prio] |-> ctx_fetch_run[prio]);

    // row starts lie below the wrap point
    for (genvar row = 0; row < QM_MAX; row++) begin : g_row
      a_row_start :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ctx_rows_load[prio] && (row < int'(ctx_qm[prio]))
          |-> ctx_row_pos[prio][row] < ctx_free_length[prio]);
    end

    a_fin_done_after_offer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fin_ctx_done[prio] |-> !ctx_loading[prio] && !ctx_offer_valid[prio]);

    // the job queue loads a task only while ready is high, so ready holds until a task is taken
    a_task_ready_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        jobq_rrec_task_ready_o[prio] && !jobq_rrec_task_valid_i[prio]
        |=> jobq_rrec_task_ready_o[prio]);

    // each ring offers its own tasks
    a_core_task_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rrec_core_task_valid_o[prio] |-> rrec_core_task_o[prio].prio == prio[0]);
  end

  // the normal ring starts no read while the high ring loads
  a_lo_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      rrec_axi_llr_cmd_valid_o[PRIO_LO]
  ) |-> $past(
      !ctx_loading[PRIO_HI]
  ));

  // segments stay inside the buffer and off the filler span
  a_seg_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_acc_valid |-> (seg_acc_len != '0) && (seg_acc_len <= LEN_W'(FE_LANES)));

  a_seg_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_acc_valid |-> seg_end <= {1'b0, ctx_ncb[seg_acc_prio]});

  a_seg_no_filler :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_acc_valid && (ctx_fillers[seg_acc_prio] != '0)
      |-> (seg_end <= {1'b0, ctx_filler_start[seg_acc_prio]}) || ({1'b0, seg_acc_pos} >= fill_end));

  // one soft-buffer read per priority and cycle
  a_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(seg_acc_valid && fin_acc_rd_valid && (seg_acc_prio == fin_acc_rd_prio)));

endmodule

bind dlp_rrec dlp_rrec_chk u_rrec_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .jobq_rrec_task_valid_i   (jobq_rrec_task_valid_i),
    .jobq_rrec_task_ready_o   (jobq_rrec_task_ready_o),
    .rrec_axi_llr_cmd_valid_o (rrec_axi_llr_cmd_valid_o),
    .axi_rrec_llr_beat_valid_i(axi_rrec_llr_beat_valid_i),
    .axi_rrec_llr_beat_ready_o(axi_rrec_llr_beat_ready_o),
    .axi_harq_rd_beat_valid_i (axi_harq_rd_beat_valid_i),
    .rrec_core_task_valid_o   (rrec_core_task_valid_o),
    .rrec_core_task_o         (rrec_core_task_o),
    .ctx_loading              (ctx_loading),
    .ctx_fetch_run            (ctx_fetch_run),
    .ctx_offer_valid          (ctx_offer_valid),
    .ctx_ncb                  (ctx_ncb),
    .ctx_filler_start         (ctx_filler_start),
    .ctx_fillers              (ctx_fillers),
    .ctx_free_length          (ctx_free_length),
    .ctx_qm                   (ctx_qm),
    .ctx_rows_load            (ctx_rows_load),
    .ctx_row_pos              (ctx_row_pos),
    .acc_ctx_done             (acc_ctx_done),
    .fin_ctx_done             (fin_ctx_done),
    .seg_acc_valid            (seg_acc_valid),
    .seg_acc_prio             (seg_acc_prio),
    .seg_acc_pos              (seg_acc_pos),
    .seg_acc_len              (seg_acc_len),
    .fin_acc_rd_valid         (fin_acc_rd_valid),
    .fin_acc_rd_prio          (fin_acc_rd_prio)
);

bind dlp_rrec dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_cb_task_t))
) u_task_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (jobq_rrec_task_valid_i),
    .ready_i  (jobq_rrec_task_ready_o),
    .payload_i(jobq_rrec_task_i)
);

bind dlp_rrec dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_rd_cmd_t))
) u_llr_cmd_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (rrec_axi_llr_cmd_valid_o),
    .ready_i  (rrec_axi_llr_cmd_ready_i),
    .payload_i(rrec_axi_llr_cmd_o)
);

bind dlp_rrec dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   (dlp_pkg::FE_LANES * dlp_pkg::LLR_W + LEN_W + 2)
) u_fetch_ctb_hs_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(fetch_ctb_valid),
    .ready_i(fetch_ctb_ready),
    .payload_i({
      fetch_ctb_data[1],
      fetch_ctb_block_end[1],
      fetch_ctb_columns[1],
      fetch_ctb_last[1],
      fetch_ctb_data[0],
      fetch_ctb_block_end[0],
      fetch_ctb_columns[0],
      fetch_ctb_last[0]
    })
);

bind dlp_rrec dlp_hs_chk #(
    .WIDTH(dlp_pkg::FE_LANES * dlp_pkg::LLR_W + $clog2(QM_MAX) + LEN_W + 2)
) u_ctb_seg_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (ctb_seg_valid),
    .ready_i  (ctb_seg_ready),
    .payload_i({ctb_seg_data, ctb_seg_prio, ctb_seg_row, ctb_seg_columns, ctb_seg_last})
);

bind dlp_rrec dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_cb_task_t))
) u_core_task_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (rrec_core_task_valid_o),
    .ready_i  (rrec_core_task_ready_i),
    .payload_i(rrec_core_task_o)
);

bind dlp_rrec dlp_hs_chk #(
    .WIDTH($bits(dlp_pkg::dlp_fin_beat_t))
) u_core_beat_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (rrec_core_beat_valid_o),
    .ready_i  (rrec_core_beat_ready_i),
    .payload_i(rrec_core_beat_o)
);

// every queue of the front end
bind dlp_rrec_fifo dlp_hs_chk #(
    .WIDTH(WIDTH)
) u_out_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_valid_o),
    .ready_i  (out_ready_i),
    .payload_i(out_data_o)
);

bind dlp_rrec_ram_fifo dlp_hs_chk #(
    .WIDTH(WIDTH)
) u_out_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (out_valid_o),
    .ready_i  (out_ready_i),
    .payload_i(out_data_o)
);
