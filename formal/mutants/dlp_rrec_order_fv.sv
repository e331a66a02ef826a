module dlp_rrec_order_fv
  import dlp_pkg::*;
#(
    localparam int unsigned QM_MAX = 8,
    localparam int unsigned ROWS_W = $clog2((COLS_MAX - 2) * LANES / FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // every port of dlp_rrec_ctx but those of the order table, per ring
    input  logic         [1:0]                        task_valid_i,
    output logic         [1:0]                        task_ready_o,
    input  dlp_cb_task_t [1:0]                        task_i,
    output dlp_cb_task_t [1:0]                        task_o,
    output logic         [1:0]                        offer_valid_o,
    output dlp_cb_task_t [1:0]                        offer_task_o,
    input  logic         [1:0]                        offer_accept_i,
    output logic         [1:0]                        loading_o,
    output logic         [1:0]                        clear_o,
    output logic         [1:0][       3:0]            qm_o,
    output logic         [1:0][   E_W-1:0]            columns_o,
    output logic         [1:0][ NCB_W-1:0]            ncb_o,
    output logic         [1:0][ NCB_W-1:0]            free_length_o,
    output logic         [1:0][ NCB_W-1:0]            filler_start_o,
    output logic         [1:0][ NCB_W-1:0]            fillers_o,
    output logic         [1:0][ROWS_W-1:0]            fin_rows_o,
    output logic         [1:0][ROWS_W-1:0]            harq_rows_o,
    output logic         [1:0]                        rows_load_o,
    output logic         [1:0][QM_MAX-1:0][NCB_W-1:0] row_pos_o,
    output logic         [1:0][QM_MAX-1:0][NCB_W-1:0] row_wrap_o,
    output logic         [1:0][QM_MAX-1:0][NCB_W-1:0] row_fill_o,
    output logic         [1:0][QM_MAX-1:0]            row_ahead_o,
    output logic         [1:0]                        fetch_start_o,
    output logic         [1:0]                        fetch_run_start_o,
    output logic         [1:0]                        fetch_run_o,
    input  logic         [1:0]                        fetch_read_error_i,
    input  logic         [1:0]                        harq_wr_free_i,
    output logic         [1:0]                        harq_rd_start_o,
    input  logic         [1:0]                        harq_rd_issued_i,
    input  logic         [1:0]                        base_beat_i,
    input  logic         [1:0]                        base_error_i,
    output logic         [1:0][ROWS_W-1:0]            base_row_o,
    input  logic         [1:0]                        acc_done_i,
    output logic         [1:0]                        fin_start_o,
    input  logic         [1:0]                        fin_done_i,
    output logic         [1:0]                        writeback_o,
    output logic         [1:0]                        harq_wr_start_o,
    output logic         [1:0]                        harq_wr_drop_o,

    // last write response of the ring's HARQ write-back, from dlp_harq
    input logic [1:0] wb_done_i,

    // read issue of the normal ring, from dlp_rrec_issue
    output logic                         issue_harq_start_o,
    output logic        [AXI_ADDR_W-1:0] issue_harq_addr_o,
    output logic        [    ROWS_W-1:0] issue_harq_rows_o,
    output logic                         issue_llr_start_o,
    output logic        [AXI_ADDR_W-1:0] issue_llr_addr_o,
    output logic        [       E_W-1:0] issue_llr_e_o,
    input  logic                         issue_llr_busy_i,
    output dlp_rd_tag_t                  issue_tag_o
);

  localparam int unsigned HARQ_ORDER_DEPTH = 8;

  logic [1:0] order_full;
  logic [1:0] order_rd_clear;
  logic [1:0] order_rd_start;
  logic [1:0] issue_idle;
  logic [1:0] task_accept;

  assign task_accept = task_valid_i & task_ready_o;

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio
    dlp_rrec_ctx #(
        .QM_MAX(QM_MAX),
        .ROWS_W(ROWS_W),
        .AHEAD (prio == PRIO_LO)
    ) u_ctx (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .task_valid_i      (task_valid_i[prio]),
        .task_ready_o      (task_ready_o[prio]),
        .task_i            (task_i[prio]),
        .order_full_i      (order_full[prio]),
        .issue_idle_i      (issue_idle[prio]),
        .task_o            (task_o[prio]),
        .offer_valid_o     (offer_valid_o[prio]),
        .offer_task_o      (offer_task_o[prio]),
        .offer_accept_i    (offer_accept_i[prio]),
        .loading_o         (loading_o[prio]),
        .clear_o           (clear_o[prio]),
        .qm_o              (qm_o[prio]),
        .columns_o         (columns_o[prio]),
        .ncb_o             (ncb_o[prio]),
        .free_length_o     (free_length_o[prio]),
        .filler_start_o    (filler_start_o[prio]),
        .fillers_o         (fillers_o[prio]),
        .fin_rows_o        (fin_rows_o[prio]),
        .harq_rows_o       (harq_rows_o[prio]),
        .rows_load_o       (rows_load_o[prio]),
        .row_pos_o         (row_pos_o[prio]),
        .row_wrap_o        (row_wrap_o[prio]),
        .row_fill_o        (row_fill_o[prio]),
        .row_ahead_o       (row_ahead_o[prio]),
        .fetch_start_o     (fetch_start_o[prio]),
        .fetch_run_start_o (fetch_run_start_o[prio]),
        .fetch_run_o       (fetch_run_o[prio]),
        .fetch_read_error_i(fetch_read_error_i[prio]),
        .harq_rd_clear_i   (order_rd_clear[prio]),
        .harq_wr_free_i    (harq_wr_free_i[prio]),
        .harq_rd_start_o   (harq_rd_start_o[prio]),
        .harq_rd_issued_i  (harq_rd_issued_i[prio]),
        .base_beat_i       (base_beat_i[prio]),
        .base_error_i      (base_error_i[prio]),
        .base_row_o        (base_row_o[prio]),
        .acc_done_i        (acc_done_i[prio]),
        .fin_start_o       (fin_start_o[prio]),
        .fin_done_i        (fin_done_i[prio]),
        .writeback_o       (writeback_o[prio]),
        .harq_wr_start_o   (harq_wr_start_o[prio]),
        .harq_wr_drop_o    (harq_wr_drop_o[prio])
    );

    // the normal ring's reads are issued ahead of its context, as in dlp_rrec
    if (prio == PRIO_LO) begin : g_ahead
      dlp_rrec_issue #(
          .ROWS_W(ROWS_W)
      ) u_issue (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .accept_i       (task_accept[prio]),
          .task_i         (task_i[prio]),
          .idle_o         (issue_idle[prio]),
          .harq_rd_clear_i(order_rd_clear[prio]),
          .harq_start_o   (issue_harq_start_o),
          .harq_addr_o    (issue_harq_addr_o),
          .harq_rows_o    (issue_harq_rows_o),
          .harq_issued_i  (harq_rd_issued_i[prio]),
          .llr_start_o    (issue_llr_start_o),
          .llr_addr_o     (issue_llr_addr_o),
          .llr_e_o        (issue_llr_e_o),
          .llr_busy_i     (issue_llr_busy_i),
          .tag_o          (issue_tag_o)
      );

      assign order_rd_start[prio] = issue_harq_start_o;
    end else begin : g_now
      assign issue_idle[prio] = 1'b1;
      assign order_rd_start[prio] = harq_rd_start_o[prio];
    end

    dlp_harq_order #(
        .DEPTH(HARQ_ORDER_DEPTH)
    ) u_order (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .accept_i  (task_accept[prio]),
        .task_i    (task_i[prio]),
        .full_o    (order_full[prio]),
        .rd_start_i(order_rd_start[prio]),
        .rd_clear_o(order_rd_clear[prio]),
        .wb_start_i(harq_wr_start_o[prio]),
        .wb_drop_i (harq_wr_drop_o[prio]),
        .wb_done_i (wb_done_i[prio])
    );
  end

endmodule

