module dlp_rrec
  import dlp_pkg::*;
#(
    localparam int unsigned QM_MAX = 8,
    localparam int unsigned ROWS   = (COLS_MAX - 2) * LANES / FE_LANES,
    localparam int unsigned ROWS_W = $clog2(ROWS),
    localparam int unsigned LEN_W  = $clog2(FE_LANES) + 1,
    localparam int unsigned LANE_W = $clog2(FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // code-block tasks
    input  logic         [1:0] jobq_rrec_task_valid_i,
    output logic         [1:0] jobq_rrec_task_ready_o,
    input  dlp_cb_task_t [1:0] jobq_rrec_task_i,
    input  logic         [1:0] order_rrec_full_i,

    // LLR reads
    output logic         [1:0] rrec_axi_llr_cmd_valid_o,
    input  logic         [1:0] rrec_axi_llr_cmd_ready_i,
    output dlp_rd_cmd_t  [1:0] rrec_axi_llr_cmd_o,
    input  logic         [1:0] axi_rrec_llr_beat_valid_i,
    output logic         [1:0] axi_rrec_llr_beat_ready_o,
    input  dlp_rd_beat_t [1:0] axi_rrec_llr_beat_i,

    // HARQ base beats
    input  logic         [1:0] axi_harq_rd_beat_valid_i,
    output logic         [1:0] axi_harq_rd_beat_ready_o,
    input  dlp_rd_beat_t [1:0] axi_harq_rd_beat_i,

    // HARQ control
    output logic [         1:0]                 rrec_harq_rd_start_o,
    output logic [         1:0][AXI_ADDR_W-1:0] rrec_harq_rd_addr_o,
    output logic [         1:0][    ROWS_W-1:0] rrec_harq_rd_beats_o,
    output logic [         1:0]                 rrec_harq_rd_issue_en_o,
    input  logic [         1:0]                 harq_rrec_rd_issued_i,
    output logic [         1:0]                 rrec_harq_wr_start_o,
    output logic [         1:0]                 rrec_order_wr_drop_o,
    output logic [         1:0][AXI_ADDR_W-1:0] rrec_harq_wr_addr_o,
    output logic [         1:0][    ROWS_W-1:0] rrec_harq_wr_beats_o,
    output logic [         1:0][     LEN_W-1:0] rrec_harq_wr_tail_o,
    output logic [         1:0][ JOB_IDX_W-1:0] rrec_harq_wr_job_o,
    output logic [         1:0]                 rrec_harq_wr_push_o,
    output logic [FE_LANES-1:0][     LLR_W-1:0] rrec_harq_wr_data_o,
    input  logic [         1:0]                 harq_rrec_wr_space_i,
    input  logic [         1:0]                 harq_rrec_wr_free_i,
    input  logic [         1:0]                 order_rrec_rd_clear_i,

    // tags of the HARQ base reads
    output dlp_rd_tag_t [1:0] rrec_harq_rd_tag_o,

    // normal-ring reads ahead
    input  logic stage_rrec_issue_en_i,
    output logic rrec_stage_run_start_o,
    output logic rrec_stage_loading_o,
    output logic rrec_stage_llr_load_o,

    // finalize offers per priority, and the shared finalize stream to the core
    output logic          [1:0] rrec_core_task_valid_o,
    input  logic          [1:0] rrec_core_task_ready_i,
    output dlp_cb_task_t  [1:0] rrec_core_task_o,
    output logic                rrec_core_beat_valid_o,
    input  logic                rrec_core_beat_ready_i,
    output dlp_fin_beat_t       rrec_core_beat_o
);

  // per-priority contexts
  dlp_cb_task_t [1:0] ctx_task;
  logic [1:0] ctx_offer_valid;
  dlp_cb_task_t [1:0] ctx_offer_task;
  logic [1:0] ctx_offer_accept;
  logic [1:0] ctx_loading;
  logic [1:0] ctx_load_start;
  logic [1:0] ctx_clear;
  logic [1:0][3:0] ctx_qm;
  logic [1:0][E_W-1:0] ctx_columns;
  logic [1:0][NCB_W-1:0] ctx_ncb;
  logic [1:0][NCB_W-1:0] ctx_free_length;
  logic [1:0][NCB_W-1:0] ctx_filler_start;
  logic [1:0][NCB_W-1:0] ctx_fillers;
  logic [1:0][ROWS_W-1:0] ctx_fin_rows;
  logic [1:0][ROWS_W-1:0] ctx_harq_rows;
  logic [1:0] ctx_rows_load;
  logic [1:0][QM_MAX-1:0][NCB_W-1:0] ctx_row_pos;
  logic [1:0][QM_MAX-1:0][NCB_W-1:0] ctx_row_wrap;
  logic [1:0][QM_MAX-1:0][NCB_W-1:0] ctx_row_fill;
  logic [1:0][QM_MAX-1:0] ctx_row_ahead;
  logic [1:0] ctx_fetch_start;
  logic [1:0] ctx_fetch_run_start;
  logic [1:0] ctx_fetch_run;
  logic [1:0][ROWS_W-1:0] ctx_base_row;
  logic [1:0] ctx_fin_start;
  logic [1:0] ctx_writeback;

  // fetch to corner turn
  logic [1:0] fetch_read_error;
  logic [1:0] fetch_ctb_valid;
  logic [1:0] fetch_ctb_ready;
  logic [1:0][FE_LANES-1:0][LLR_W-1:0] fetch_ctb_data;
  logic [1:0] fetch_ctb_block_end;
  logic [1:0][LEN_W-1:0] fetch_ctb_columns;
  logic [1:0] fetch_ctb_last;
  logic [1:0] fetch_issue_en;
  dlp_rd_tag_t [1:0] ctx_rd_tag;
  logic [1:0] ctx_harq_rd_start;
  logic [1:0] issue_idle;
  logic [1:0] issue_llr_start;
  logic [1:0][AXI_ADDR_W-1:0] issue_llr_addr;
  logic [1:0][E_W-1:0] issue_llr_e;
  dlp_rd_tag_t [1:0] issue_tag;
  logic [1:0] issue_en;
  logic [1:0] fetch_issue_busy;
  logic [1:0] fetch_issue_load;

  // corner turn to segmenter
  logic ctb_seg_valid;
  logic ctb_seg_ready;
  logic ctb_seg_prio;
  logic [$clog2(QM_MAX)-1:0] ctb_seg_row;
  logic [LEN_W-1:0] ctb_seg_columns;
  logic ctb_seg_last;
  logic [FE_LANES-1:0][LLR_W-1:0] ctb_seg_data;

  // segmenter to accumulator
  logic seg_acc_valid;
  logic seg_acc_prio;
  logic [NCB_W-1:0] seg_acc_pos;
  logic [LEN_W-1:0] seg_acc_len;
  logic [LANE_W-1:0] seg_acc_offset;
  logic seg_acc_last;
  logic [FE_LANES-1:0][LLR_W-1:0] seg_acc_data;
  logic [1:0] acc_ctx_done;

  // finalize
  logic fin_acc_rd_valid;
  logic fin_acc_rd_prio;
  logic [ROWS_W-1:0] fin_acc_rd_row;
  logic [FE_LANES-1:0][LLR_W-1:0] acc_fin_rd_data;
  logic acc_fin_rd_row_valid;
  logic [1:0] fin_ctx_done;

  logic [1:0] base_valid;
  logic [1:0][FE_LANES-1:0][LLR_W-1:0] base_data;

  localparam logic [LLR_W-1:0] LLR_MIN_RAW = {1'b1, {(LLR_W - 1) {1'b0}}};

  // the normal ring issues no reads while the high ring loads, and reads ahead only into reserved room
  assign fetch_issue_en[PRIO_LO] = !ctx_loading[PRIO_HI];
  assign fetch_issue_en[PRIO_HI] = 1'b1;
  assign issue_en[PRIO_LO] = fetch_issue_en[PRIO_LO] && stage_rrec_issue_en_i;
  assign issue_en[PRIO_HI] = fetch_issue_en[PRIO_HI];

  // the staging buffer steps to the code block as it enters the soft buffer, so that a burst
  // issued in its clear cycle goes straight to it
  assign rrec_stage_run_start_o = ctx_load_start[PRIO_LO];
  assign rrec_stage_loading_o = ctx_loading[PRIO_LO];
  assign rrec_stage_llr_load_o = fetch_issue_load[PRIO_LO];

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio
    dlp_rrec_ctx #(
        .QM_MAX(QM_MAX),
        .ROWS_W(ROWS_W),
        .AHEAD (prio == PRIO_LO)
    ) u_ctx (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .task_valid_i      (jobq_rrec_task_valid_i[prio]),
        .task_ready_o      (jobq_rrec_task_ready_o[prio]),
        .task_i            (jobq_rrec_task_i[prio]),
        .order_full_i      (order_rrec_full_i[prio]),
        .issue_idle_i      (issue_idle[prio]),
        .task_o            (ctx_task[prio]),
        .offer_valid_o     (ctx_offer_valid[prio]),
        .offer_task_o      (ctx_offer_task[prio]),
        .offer_accept_i    (ctx_offer_accept[prio]),
        .loading_o         (ctx_loading[prio]),
        .load_start_o      (ctx_load_start[prio]),
        .clear_o           (ctx_clear[prio]),
        .qm_o              (ctx_qm[prio]),
        .columns_o         (ctx_columns[prio]),
        .ncb_o             (ctx_ncb[prio]),
        .free_length_o     (ctx_free_length[prio]),
        .filler_start_o    (ctx_filler_start[prio]),
        .fillers_o         (ctx_fillers[prio]),
        .fin_rows_o        (ctx_fin_rows[prio]),
        .harq_rows_o       (ctx_harq_rows[prio]),
        .rows_load_o       (ctx_rows_load[prio]),
        .row_pos_o         (ctx_row_pos[prio]),
        .row_wrap_o        (ctx_row_wrap[prio]),
        .row_fill_o        (ctx_row_fill[prio]),
        .row_ahead_o       (ctx_row_ahead[prio]),
        .fetch_start_o     (ctx_fetch_start[prio]),
        .fetch_run_start_o (ctx_fetch_run_start[prio]),
        .fetch_run_o       (ctx_fetch_run[prio]),
        .fetch_read_error_i(fetch_read_error[prio]),
        .harq_rd_clear_i   (order_rrec_rd_clear_i[prio]),
        .harq_wr_free_i    (harq_rrec_wr_free_i[prio]),
        .harq_rd_start_o   (ctx_harq_rd_start[prio]),
        .harq_rd_issued_i  (harq_rrec_rd_issued_i[prio]),
        .base_beat_i       (base_valid[prio]),
        .base_error_i      (axi_harq_rd_beat_i[prio].err),
        .base_row_o        (ctx_base_row[prio]),
        .acc_done_i        (acc_ctx_done[prio]),
        .fin_start_o       (ctx_fin_start[prio]),
        .fin_done_i        (fin_ctx_done[prio]),
        .writeback_o       (ctx_writeback[prio]),
        .harq_wr_start_o   (rrec_harq_wr_start_o[prio]),
        .harq_wr_drop_o    (rrec_order_wr_drop_o[prio])
    );

    // reads carry the slot and code block of their task, which holds until its last beat
    assign ctx_rd_tag[prio].ring = ctx_task[prio].prio;
    assign ctx_rd_tag[prio].slot = ctx_task[prio].slot;
    assign ctx_rd_tag[prio].cb_index = ctx_task[prio].cb_index;

    // The normal ring issues the reads of its youngest task, which can be up to two code blocks
    // ahead of the soft buffer. The high ring issues the reads of the task in its soft buffer.
    if (prio == PRIO_LO) begin : g_ahead
      dlp_rrec_issue #(
          .ROWS_W(ROWS_W)
      ) u_issue (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .accept_i       (jobq_rrec_task_valid_i[prio] && jobq_rrec_task_ready_o[prio]),
          .task_i         (jobq_rrec_task_i[prio]),
          .idle_o         (issue_idle[prio]),
          .harq_rd_clear_i(order_rrec_rd_clear_i[prio]),
          .harq_start_o   (rrec_harq_rd_start_o[prio]),
          .harq_addr_o    (rrec_harq_rd_addr_o[prio]),
          .harq_rows_o    (rrec_harq_rd_beats_o[prio]),
          .harq_issued_i  (harq_rrec_rd_issued_i[prio]),
          .llr_start_o    (issue_llr_start[prio]),
          .llr_addr_o     (issue_llr_addr[prio]),
          .llr_e_o        (issue_llr_e[prio]),
          .llr_busy_i     (fetch_issue_busy[prio]),
          .tag_o          (issue_tag[prio])
      );

      logic unused_now;
      assign unused_now = ^{ctx_rd_tag[prio], ctx_harq_rd_start[prio]};
    end else begin : g_now
      assign issue_idle[prio] = 1'b1;
      assign rrec_harq_rd_start_o[prio] = ctx_harq_rd_start[prio];
      assign rrec_harq_rd_addr_o[prio] = ctx_task[prio].harq_in_addr;
      assign rrec_harq_rd_beats_o[prio] = ctx_harq_rows[prio];
      assign issue_llr_start[prio] = ctx_fetch_start[prio];
      assign issue_llr_addr[prio] = ctx_task[prio].llr_addr;
      assign issue_llr_e[prio] = ctx_task[prio].e;
      assign issue_tag[prio] = ctx_rd_tag[prio];

      logic unused_busy;
      assign unused_busy = fetch_issue_busy[prio] ^ ctx_load_start[prio];
    end

    dlp_rrec_fetch u_fetch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (ctx_fetch_start[prio]),
        .start_llr_addr_i(ctx_task[prio].llr_addr),
        .start_e_i       (ctx_task[prio].e),
        .issue_start_i   (issue_llr_start[prio]),
        .issue_llr_addr_i(issue_llr_addr[prio]),
        .issue_e_i       (issue_llr_e[prio]),
        .tag_i           (issue_tag[prio]),
        .issue_en_i      (issue_en[prio]),
        .issue_busy_o    (fetch_issue_busy[prio]),
        .issue_load_o    (fetch_issue_load[prio]),
        .run_start_i     (ctx_fetch_run_start[prio]),
        .run_i           (ctx_fetch_run[prio]),
        .qm_i            (ctx_qm[prio]),
        .columns_i       (ctx_columns[prio]),
        .read_error_o    (fetch_read_error[prio]),
        .llr_cmd_valid_o (rrec_axi_llr_cmd_valid_o[prio]),
        .llr_cmd_ready_i (rrec_axi_llr_cmd_ready_i[prio]),
        .llr_cmd_o       (rrec_axi_llr_cmd_o[prio]),
        .llr_beat_valid_i(axi_rrec_llr_beat_valid_i[prio]),
        .llr_beat_ready_o(axi_rrec_llr_beat_ready_o[prio]),
        .llr_beat_i      (axi_rrec_llr_beat_i[prio]),
        .beat_valid_o    (fetch_ctb_valid[prio]),
        .beat_ready_i    (fetch_ctb_ready[prio]),
        .beat_data_o     (fetch_ctb_data[prio]),
        .beat_block_end_o(fetch_ctb_block_end[prio]),
        .beat_columns_o  (fetch_ctb_columns[prio]),
        .beat_last_o     (fetch_ctb_last[prio])
    );

    // HARQ base rows are written as they arrive, but not in the clear cycle, which the staged beats
    // of the normal ring can already show
    assign axi_harq_rd_beat_ready_o[prio] = ctx_loading[prio] && !ctx_clear[prio];
    assign base_valid[prio] = axi_harq_rd_beat_valid_i[prio] && axi_harq_rd_beat_ready_o[prio];

    always_comb begin
      for (int lane = 0; lane < FE_LANES; lane++) begin
        base_data[prio][lane] = axi_harq_rd_beat_i[prio].data[lane*LLR_W+:LLR_W];
        if (base_data[prio][lane] == LLR_MIN_RAW) begin
          base_data[prio][lane] = LLR_MIN_RAW + 1'b1;
        end
      end
    end

    assign rrec_harq_wr_addr_o[prio] = ctx_task[prio].harq_out_addr;
    assign rrec_harq_wr_beats_o[prio] = ctx_harq_rows[prio];
    assign rrec_harq_wr_tail_o[prio] = (ctx_ncb[prio][LANE_W-1:0] == '0) ? LEN_W'(FE_LANES)
                                                                        : LEN_W'(ctx_ncb[prio][LANE_W-1:0]);
    assign rrec_harq_wr_job_o[prio] = ctx_task[prio].job;
  end

  assign rrec_harq_rd_issue_en_o = issue_en;
  assign rrec_harq_rd_tag_o = issue_tag;

  dlp_rrec_ctb #(
      .QM_MAX(QM_MAX)
  ) u_ctb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .qm_i          (ctx_qm),
      .in_valid_i    (fetch_ctb_valid),
      .in_ready_o    (fetch_ctb_ready),
      .in_data_i     (fetch_ctb_data),
      .in_block_end_i(fetch_ctb_block_end),
      .in_columns_i  (fetch_ctb_columns),
      .in_last_i     (fetch_ctb_last),
      .out_valid_o   (ctb_seg_valid),
      .out_ready_i   (ctb_seg_ready),
      .out_prio_o    (ctb_seg_prio),
      .out_row_o     (ctb_seg_row),
      .out_columns_o (ctb_seg_columns),
      .out_last_o    (ctb_seg_last),
      .out_data_o    (ctb_seg_data)
  );

  dlp_rrec_seg #(
      .QM_MAX(QM_MAX)
  ) u_seg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_length_i (ctx_free_length),
      .filler_start_i(ctx_filler_start),
      .fillers_i     (ctx_fillers),
      .rows_load_i   (ctx_rows_load),
      .row_pos_i     (ctx_row_pos),
      .row_wrap_i    (ctx_row_wrap),
      .row_fill_i    (ctx_row_fill),
      .row_ahead_i   (ctx_row_ahead),
      .in_valid_i    (ctb_seg_valid),
      .in_ready_o    (ctb_seg_ready),
      .in_prio_i     (ctb_seg_prio),
      .in_row_i      (ctb_seg_row),
      .in_columns_i  (ctb_seg_columns),
      .in_last_i     (ctb_seg_last),
      .in_data_i     (ctb_seg_data),
      .seg_valid_o   (seg_acc_valid),
      .seg_prio_o    (seg_acc_prio),
      .seg_pos_o     (seg_acc_pos),
      .seg_len_o     (seg_acc_len),
      .seg_offset_o  (seg_acc_offset),
      .seg_last_o    (seg_acc_last),
      .seg_data_o    (seg_acc_data)
  );

  dlp_rrec_acc #(
      .ROWS(ROWS)
  ) u_acc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (ctx_clear),
      .seg_valid_i       (seg_acc_valid),
      .seg_prio_i        (seg_acc_prio),
      .seg_pos_i         (seg_acc_pos),
      .seg_len_i         (seg_acc_len),
      .seg_offset_i      (seg_acc_offset),
      .seg_last_i        (seg_acc_last),
      .seg_data_i        (seg_acc_data),
      .acc_done_o        (acc_ctx_done),
      .base_valid_i      (base_valid),
      .base_row_i        (ctx_base_row),
      .base_data_i       (base_data),
      .fin_rd_valid_i    (fin_acc_rd_valid),
      .fin_rd_prio_i     (fin_acc_rd_prio),
      .fin_rd_row_i      (fin_acc_rd_row),
      .fin_rd_data_o     (acc_fin_rd_data),
      .fin_rd_row_valid_o(acc_fin_rd_row_valid)
  );

  // one finalize offer per ring, each held until its bank takes it
  assign rrec_core_task_valid_o = ctx_offer_valid;
  assign rrec_core_task_o = ctx_offer_task;
  assign ctx_offer_accept = ctx_offer_valid & rrec_core_task_ready_i;

  dlp_rrec_fin #(
      .ROWS_W(ROWS_W)
  ) u_fin (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fin_start_i       (ctx_fin_start),
      .fin_rows_i        (ctx_fin_rows),
      .harq_rows_i       (ctx_harq_rows),
      .ncb_i             (ctx_ncb),
      .filler_start_i    (ctx_filler_start),
      .fillers_i         (ctx_fillers),
      .writeback_i       (ctx_writeback),
      .fin_done_o        (fin_ctx_done),
      .fin_rd_valid_o    (fin_acc_rd_valid),
      .fin_rd_prio_o     (fin_acc_rd_prio),
      .fin_rd_row_o      (fin_acc_rd_row),
      .fin_rd_data_i     (acc_fin_rd_data),
      .fin_rd_row_valid_i(acc_fin_rd_row_valid),
      .harq_space_i      (harq_rrec_wr_space_i),
      .harq_push_o       (rrec_harq_wr_push_o),
      .harq_push_data_o  (rrec_harq_wr_data_o),
      .beat_valid_o      (rrec_core_beat_valid_o),
      .beat_ready_i      (rrec_core_beat_ready_i),
      .beat_o            (rrec_core_beat_o)
  );

endmodule
