module dlp_front
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // code-block tasks
    input  logic         [1:0] jobq_rrec_task_valid_i,
    output logic         [1:0] jobq_rrec_task_ready_o,
    input  dlp_cb_task_t [1:0] jobq_rrec_task_i,

    // LLR reads
    output logic         [1:0] rrec_axi_llr_cmd_valid_o,
    input  logic         [1:0] rrec_axi_llr_cmd_ready_i,
    output dlp_rd_cmd_t  [1:0] rrec_axi_llr_cmd_o,
    input  logic         [1:0] axi_rrec_llr_beat_valid_i,
    output logic         [1:0] axi_rrec_llr_beat_ready_o,
    input  dlp_rd_beat_t [1:0] axi_rrec_llr_beat_i,

    // HARQ reads
    output logic         [1:0] harq_axi_rd_cmd_valid_o,
    input  logic         [1:0] harq_axi_rd_cmd_ready_i,
    output dlp_rd_cmd_t  [1:0] harq_axi_rd_cmd_o,
    input  logic         [1:0] axi_harq_rd_beat_valid_i,
    output logic         [1:0] axi_harq_rd_beat_ready_o,
    input  dlp_rd_beat_t [1:0] axi_harq_rd_beat_i,

    // HARQ write-back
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
    output logic [1:0][JOB_IDX_W-1:0] harq_axi_wb_job_o,

    // finalize offers per priority, and the shared finalize stream to the core
    output logic          [1:0] rrec_core_task_valid_o,
    input  logic          [1:0] rrec_core_task_ready_i,
    output dlp_cb_task_t  [1:0] rrec_core_task_o,
    output logic                rrec_core_beat_valid_o,
    input  logic                rrec_core_beat_ready_i,
    output dlp_fin_beat_t       rrec_core_beat_o
);

  localparam int unsigned ROWS_W = $clog2((COLS_MAX - 2) * LANES / FE_LANES);
  localparam int unsigned LEN_W = $clog2(FE_LANES) + 1;
  localparam int unsigned HARQ_ORDER_DEPTH = 8;

  logic         [         1:0]                 rrec_harq_rd_start;
  logic         [         1:0][AXI_ADDR_W-1:0] rrec_harq_rd_addr;
  logic         [         1:0][    ROWS_W-1:0] rrec_harq_rd_beats;
  dlp_rd_tag_t  [         1:0]                 rrec_harq_rd_tag;
  logic         [         1:0]                 rrec_harq_rd_issue_en;
  logic         [         1:0]                 harq_rrec_rd_issued;
  logic         [         1:0]                 rrec_harq_wr_start;
  logic         [         1:0][AXI_ADDR_W-1:0] rrec_harq_wr_addr;
  logic         [         1:0][    ROWS_W-1:0] rrec_harq_wr_beats;
  logic         [         1:0][     LEN_W-1:0] rrec_harq_wr_tail;
  logic         [         1:0][ JOB_IDX_W-1:0] rrec_harq_wr_job;
  logic         [         1:0]                 rrec_harq_wr_push;
  logic         [FE_LANES-1:0][     LLR_W-1:0] rrec_harq_wr_data;
  logic         [         1:0]                 harq_rrec_wr_space;
  logic         [         1:0]                 harq_rrec_wr_free;
  logic         [         1:0]                 harq_order_wr_done;
  logic         [         1:0]                 rrec_order_wr_drop;
  logic         [         1:0]                 order_rrec_full;
  logic         [         1:0]                 order_rrec_rd_clear;
  logic         [         1:0]                 jobq_order_task_accept;
  logic         [         1:0]                 harq_rrec_rd_load;
  logic                                        stage_rrec_issue_en;
  logic                                        rrec_stage_run_start;
  logic                                        rrec_stage_loading;
  logic                                        rrec_stage_llr_load;

  // read beats as the soft buffers see them
  logic         [         1:0]                 front_llr_beat_valid;
  logic         [         1:0]                 front_llr_beat_ready;
  dlp_rd_beat_t [         1:0]                 front_llr_beat;
  logic         [         1:0]                 front_harq_beat_valid;
  logic         [         1:0]                 front_harq_beat_ready;
  dlp_rd_beat_t [         1:0]                 front_harq_beat;

  // normal-ring reads ahead pass the staging buffer, high-ring reads go straight to the soft buffer
  dlp_front_stage u_stage (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .accept_i(jobq_order_task_accept[PRIO_LO]),
      .run_start_i(rrec_stage_run_start),
      .loading_i(rrec_stage_loading),
      .load_i({rrec_stage_llr_load, harq_rrec_rd_load[PRIO_LO]}),
      .grant_i({
        rrec_axi_llr_cmd_valid_o[PRIO_LO] && rrec_axi_llr_cmd_ready_i[PRIO_LO],
        harq_axi_rd_cmd_valid_o[PRIO_LO] && harq_axi_rd_cmd_ready_i[PRIO_LO]
      }),
      .grant_len_i({rrec_axi_llr_cmd_o[PRIO_LO].len, harq_axi_rd_cmd_o[PRIO_LO].len}),
      .issue_en_o(stage_rrec_issue_en),
      .in_valid_i({axi_rrec_llr_beat_valid_i[PRIO_LO], axi_harq_rd_beat_valid_i[PRIO_LO]}),
      .in_ready_o({axi_rrec_llr_beat_ready_o[PRIO_LO], axi_harq_rd_beat_ready_o[PRIO_LO]}),
      .in_beat_i({axi_rrec_llr_beat_i[PRIO_LO], axi_harq_rd_beat_i[PRIO_LO]}),
      .out_valid_o({front_llr_beat_valid[PRIO_LO], front_harq_beat_valid[PRIO_LO]}),
      .out_ready_i({front_llr_beat_ready[PRIO_LO], front_harq_beat_ready[PRIO_LO]}),
      .out_beat_o({front_llr_beat[PRIO_LO], front_harq_beat[PRIO_LO]})
  );

  assign front_llr_beat_valid[PRIO_HI] = axi_rrec_llr_beat_valid_i[PRIO_HI];
  assign axi_rrec_llr_beat_ready_o[PRIO_HI] = front_llr_beat_ready[PRIO_HI];
  assign front_llr_beat[PRIO_HI] = axi_rrec_llr_beat_i[PRIO_HI];
  assign front_harq_beat_valid[PRIO_HI] = axi_harq_rd_beat_valid_i[PRIO_HI];
  assign axi_harq_rd_beat_ready_o[PRIO_HI] = front_harq_beat_ready[PRIO_HI];
  assign front_harq_beat[PRIO_HI] = axi_harq_rd_beat_i[PRIO_HI];

  dlp_rrec u_rrec (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .jobq_rrec_task_valid_i   (jobq_rrec_task_valid_i),
      .jobq_rrec_task_ready_o   (jobq_rrec_task_ready_o),
      .jobq_rrec_task_i         (jobq_rrec_task_i),
      .order_rrec_full_i        (order_rrec_full),
      .rrec_axi_llr_cmd_valid_o (rrec_axi_llr_cmd_valid_o),
      .rrec_axi_llr_cmd_ready_i (rrec_axi_llr_cmd_ready_i),
      .rrec_axi_llr_cmd_o       (rrec_axi_llr_cmd_o),
      .axi_rrec_llr_beat_valid_i(front_llr_beat_valid),
      .axi_rrec_llr_beat_ready_o(front_llr_beat_ready),
      .axi_rrec_llr_beat_i      (front_llr_beat),
      .axi_harq_rd_beat_valid_i (front_harq_beat_valid),
      .axi_harq_rd_beat_ready_o (front_harq_beat_ready),
      .axi_harq_rd_beat_i       (front_harq_beat),
      .rrec_harq_rd_start_o     (rrec_harq_rd_start),
      .rrec_harq_rd_addr_o      (rrec_harq_rd_addr),
      .rrec_harq_rd_beats_o     (rrec_harq_rd_beats),
      .rrec_harq_rd_tag_o       (rrec_harq_rd_tag),
      .stage_rrec_issue_en_i    (stage_rrec_issue_en),
      .rrec_stage_run_start_o   (rrec_stage_run_start),
      .rrec_stage_loading_o     (rrec_stage_loading),
      .rrec_stage_llr_load_o    (rrec_stage_llr_load),
      .rrec_harq_rd_issue_en_o  (rrec_harq_rd_issue_en),
      .harq_rrec_rd_issued_i    (harq_rrec_rd_issued),
      .rrec_harq_wr_start_o     (rrec_harq_wr_start),
      .rrec_order_wr_drop_o     (rrec_order_wr_drop),
      .rrec_harq_wr_addr_o      (rrec_harq_wr_addr),
      .rrec_harq_wr_beats_o     (rrec_harq_wr_beats),
      .rrec_harq_wr_tail_o      (rrec_harq_wr_tail),
      .rrec_harq_wr_job_o       (rrec_harq_wr_job),
      .rrec_harq_wr_push_o      (rrec_harq_wr_push),
      .rrec_harq_wr_data_o      (rrec_harq_wr_data),
      .harq_rrec_wr_space_i     (harq_rrec_wr_space),
      .harq_rrec_wr_free_i      (harq_rrec_wr_free),
      .order_rrec_rd_clear_i    (order_rrec_rd_clear),
      .rrec_core_task_valid_o   (rrec_core_task_valid_o),
      .rrec_core_task_ready_i   (rrec_core_task_ready_i),
      .rrec_core_task_o         (rrec_core_task_o),
      .rrec_core_beat_valid_o   (rrec_core_beat_valid_o),
      .rrec_core_beat_ready_i   (rrec_core_beat_ready_i),
      .rrec_core_beat_o         (rrec_core_beat_o)
  );

  dlp_harq #(
      .ROWS_W  (ROWS_W),
      .WB_DEPTH(HARQ_ORDER_DEPTH)
  ) u_harq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .rrec_harq_rd_start_i    (rrec_harq_rd_start),
      .rrec_harq_rd_addr_i     (rrec_harq_rd_addr),
      .rrec_harq_rd_beats_i    (rrec_harq_rd_beats),
      .rrec_harq_rd_tag_i      (rrec_harq_rd_tag),
      .rrec_harq_rd_issue_en_i (rrec_harq_rd_issue_en),
      .harq_rrec_rd_issued_o   (harq_rrec_rd_issued),
      .harq_rrec_rd_load_o     (harq_rrec_rd_load),
      .harq_axi_rd_cmd_valid_o (harq_axi_rd_cmd_valid_o),
      .harq_axi_rd_cmd_ready_i (harq_axi_rd_cmd_ready_i),
      .harq_axi_rd_cmd_o       (harq_axi_rd_cmd_o),
      .rrec_harq_wr_start_i    (rrec_harq_wr_start),
      .rrec_harq_wr_addr_i     (rrec_harq_wr_addr),
      .rrec_harq_wr_beats_i    (rrec_harq_wr_beats),
      .rrec_harq_wr_tail_i     (rrec_harq_wr_tail),
      .rrec_harq_wr_job_i      (rrec_harq_wr_job),
      .rrec_harq_wr_push_i     (rrec_harq_wr_push),
      .rrec_harq_wr_data_i     (rrec_harq_wr_data),
      .harq_rrec_wr_space_o    (harq_rrec_wr_space),
      .harq_rrec_wr_free_o     (harq_rrec_wr_free),
      .harq_order_wr_done_o    (harq_order_wr_done),
      .harq_axi_wr_cmd_valid_o (harq_axi_wr_cmd_valid_o),
      .harq_axi_wr_cmd_ready_i (harq_axi_wr_cmd_ready_i),
      .harq_axi_wr_cmd_o       (harq_axi_wr_cmd_o),
      .harq_axi_wr_beat_valid_o(harq_axi_wr_beat_valid_o),
      .harq_axi_wr_beat_ready_i(harq_axi_wr_beat_ready_i),
      .harq_axi_wr_beat_o      (harq_axi_wr_beat_o),
      .axi_harq_wr_resp_valid_i(axi_harq_wr_resp_valid_i),
      .axi_harq_wr_resp_err_i  (axi_harq_wr_resp_err_i),
      .harq_axi_wb_open_o      (harq_axi_wb_open_o),
      .harq_axi_wb_job_o       (harq_axi_wb_job_o)
  );

  // HARQ-out ranges per ring, held from task intake to the last write response
  assign jobq_order_task_accept = jobq_rrec_task_valid_i & jobq_rrec_task_ready_o;

  for (genvar prio = 0; prio < 2; prio++) begin : g_order
    dlp_harq_order #(
        .DEPTH(HARQ_ORDER_DEPTH)
    ) u_order (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .accept_i  (jobq_order_task_accept[prio]),
        .task_i    (jobq_rrec_task_i[prio]),
        .full_o    (order_rrec_full[prio]),
        .rd_start_i(rrec_harq_rd_start[prio]),
        .rd_clear_o(order_rrec_rd_clear[prio]),
        .wb_start_i(rrec_harq_wr_start[prio]),
        .wb_drop_i (rrec_order_wr_drop[prio]),
        .wb_done_i (harq_order_wr_done[prio])
    );
  end

endmodule
