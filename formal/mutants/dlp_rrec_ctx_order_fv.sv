module dlp_rrec_ctx_order_fv
  import dlp_pkg::*;
#(
    localparam int unsigned QM_MAX = 8,
    localparam int unsigned ROWS_W = $clog2((COLS_MAX - 2) * LANES / FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // every port of dlp_rrec_ctx but those of the order table
    input  logic                                 task_valid_i,
    output logic                                 task_ready_o,
    input  dlp_cb_task_t                         task_i,
    output dlp_cb_task_t                         task_o,
    output logic                                 offer_valid_o,
    output dlp_cb_task_t                         offer_task_o,
    input  logic                                 offer_accept_i,
    output logic                                 loading_o,
    output logic                                 clear_o,
    output logic         [       3:0]            qm_o,
    output logic         [   E_W-1:0]            columns_o,
    output logic         [ NCB_W-1:0]            ncb_o,
    output logic         [ NCB_W-1:0]            free_length_o,
    output logic         [ NCB_W-1:0]            filler_start_o,
    output logic         [ NCB_W-1:0]            fillers_o,
    output logic         [ROWS_W-1:0]            fin_rows_o,
    output logic         [ROWS_W-1:0]            harq_rows_o,
    output logic                                 rows_load_o,
    output logic         [QM_MAX-1:0][NCB_W-1:0] row_pos_o,
    output logic         [QM_MAX-1:0][NCB_W-1:0] row_wrap_o,
    output logic         [QM_MAX-1:0][NCB_W-1:0] row_fill_o,
    output logic         [QM_MAX-1:0]            row_ahead_o,
    output logic                                 fetch_start_o,
    output logic                                 fetch_run_start_o,
    output logic                                 fetch_run_o,
    input  logic                                 fetch_read_error_i,
    input  logic                                 harq_wr_free_i,
    output logic                                 harq_rd_start_o,
    input  logic                                 harq_rd_issued_i,
    input  logic                                 base_beat_i,
    input  logic                                 base_error_i,
    output logic         [ROWS_W-1:0]            base_row_o,
    input  logic                                 acc_done_i,
    output logic                                 fin_start_o,
    input  logic                                 fin_done_i,
    output logic                                 writeback_o,
    output logic                                 harq_wr_start_o,
    output logic                                 harq_wr_drop_o,

    // last write response of the ring's HARQ write-back, from dlp_harq
    input logic wb_done_i
);

  logic order_full;
  logic order_rd_clear;
  logic task_accept;

  assign task_accept = task_valid_i && task_ready_o;

  dlp_rrec_ctx #(
      .QM_MAX(QM_MAX),
      .ROWS_W(ROWS_W)
  ) u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .task_valid_i      (task_valid_i),
      .task_ready_o      (task_ready_o),
      .task_i            (task_i),
      .order_full_i      (order_full),
      .task_o            (task_o),
      .offer_valid_o     (offer_valid_o),
      .offer_task_o      (offer_task_o),
      .offer_accept_i    (offer_accept_i),
      .loading_o         (loading_o),
      .clear_o           (clear_o),
      .qm_o              (qm_o),
      .columns_o         (columns_o),
      .ncb_o             (ncb_o),
      .free_length_o     (free_length_o),
      .filler_start_o    (filler_start_o),
      .fillers_o         (fillers_o),
      .fin_rows_o        (fin_rows_o),
      .harq_rows_o       (harq_rows_o),
      .rows_load_o       (rows_load_o),
      .row_pos_o         (row_pos_o),
      .row_wrap_o        (row_wrap_o),
      .row_fill_o        (row_fill_o),
      .row_ahead_o       (row_ahead_o),
      .fetch_start_o     (fetch_start_o),
      .fetch_run_start_o (fetch_run_start_o),
      .fetch_run_o       (fetch_run_o),
      .fetch_read_error_i(fetch_read_error_i),
      .harq_rd_clear_i   (order_rd_clear),
      .harq_wr_free_i    (harq_wr_free_i),
      .harq_rd_start_o   (harq_rd_start_o),
      .harq_rd_issued_i  (harq_rd_issued_i),
      .base_beat_i       (base_beat_i),
      .base_error_i      (base_error_i),
      .base_row_o        (base_row_o),
      .acc_done_i        (acc_done_i),
      .fin_start_o       (fin_start_o),
      .fin_done_i        (fin_done_i),
      .writeback_o       (writeback_o),
      .harq_wr_start_o   (harq_wr_start_o),
      .harq_wr_drop_o    (harq_wr_drop_o)
  );

  dlp_harq_order #(
      .DEPTH(8)
  ) u_order (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .accept_i  (task_accept),
      .task_i    (task_i),
      .full_o    (order_full),
      .rd_start_i(harq_rd_start_o),
      .rd_clear_o(order_rd_clear),
      .wb_start_i(harq_wr_start_o),
      .wb_drop_i (harq_wr_drop_o),
      .wb_done_i (wb_done_i)
  );

endmodule
