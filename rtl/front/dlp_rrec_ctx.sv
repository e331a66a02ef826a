module dlp_rrec_ctx
  import dlp_pkg::*;
#(
    parameter int unsigned QM_MAX = 8,
    parameter int unsigned ROWS_W = 9,
    parameter bit AHEAD = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // tasks
    input  logic         task_valid_i,
    output logic         task_ready_o,
    input  dlp_cb_task_t task_i,
    input  logic         order_full_i,
    input  logic         issue_idle_i,
    output dlp_cb_task_t task_o,

    // finalize offer
    output logic         offer_valid_o,
    output dlp_cb_task_t offer_task_o,
    input  logic         offer_accept_i,
    output logic         loading_o,

    // code parameters, stable from the end of setup to the end of finalize
    output logic                         load_start_o,
    output logic                         clear_o,
    output logic [       3:0]            qm_o,
    output logic [   E_W-1:0]            columns_o,
    output logic [ NCB_W-1:0]            ncb_o,
    output logic [ NCB_W-1:0]            free_length_o,
    output logic [ NCB_W-1:0]            filler_start_o,
    output logic [ NCB_W-1:0]            fillers_o,
    output logic [ROWS_W-1:0]            fin_rows_o,
    output logic [ROWS_W-1:0]            harq_rows_o,
    output logic                         rows_load_o,
    output logic [QM_MAX-1:0][NCB_W-1:0] row_pos_o,
    output logic [QM_MAX-1:0][NCB_W-1:0] row_wrap_o,
    output logic [QM_MAX-1:0][NCB_W-1:0] row_fill_o,
    output logic [QM_MAX-1:0]            row_ahead_o,

    // LLR fetch
    output logic fetch_start_o,
    output logic fetch_run_start_o,
    output logic fetch_run_o,
    input  logic fetch_read_error_i,

    // HARQ base
    input  logic              harq_rd_clear_i,
    input  logic              harq_wr_free_i,
    output logic              harq_rd_start_o,
    input  logic              harq_rd_issued_i,
    input  logic              base_beat_i,
    input  logic              base_error_i,
    output logic [ROWS_W-1:0] base_row_o,

    // accumulate, finalize and write-back
    input  logic acc_done_i,
    output logic fin_start_o,
    input  logic fin_done_i,
    output logic writeback_o,
    output logic harq_wr_start_o,
    output logic harq_wr_drop_o
);

  localparam int unsigned STEP_W = $clog2(E_W + 1);
  localparam int unsigned ROW_IDX_W = $clog2(QM_MAX);
  localparam int unsigned ROW_ENTRIES_W = $clog2(FE_LANES);

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_LOAD,
    PH_OFFER,
    PH_FIN
  } phase_e;

  typedef enum logic [2:0] {
    SU_PREP,
    SU_DIV,
    SU_MOD,
    SU_ROWS,
    SU_DONE
  } setup_e;

  typedef enum logic [1:0] {
    HQ_WAIT,
    HQ_ISSUE,
    HQ_DONE
  } harq_e;

  phase_e phase_q;
  setup_e setup_q;
  harq_e harq_q;
  dlp_cb_task_t task_q;
  dlp_cb_task_t [1:0] pend_q;
  logic [1:0] pend_cnt_q;
  logic out_of_reset_q;
  logic clear_q;
  logic rows_load_q;
  logic fetch_started_q;
  logic run_q;
  logic read_error_q;
  logic [ROWS_W-1:0] base_left_q;
  logic [ROWS_W-1:0] base_row_q;

  // derived parameters
  logic [NCB_W-1:0] filler_start_q;
  logic [NCB_W-1:0] free_length_q;
  logic [NCB_W-1:0] k0_free_q;
  logic [ROWS_W-1:0] fin_rows_q;
  logic [ROWS_W-1:0] harq_rows_q;
  logic [E_W-1:0] columns_q;

  // shift-subtract divider
  logic [E_W-1:0] div_dividend_q;
  logic [E_W-3:0] div_quotient_q;
  logic [NCB_W-1:0] div_rem_q;
  logic [NCB_W-1:0] div_divisor_q;
  logic [STEP_W-1:0] div_step_q;
  logic [1:0][NCB_W:0] div_rem_shift;
  logic [1:0][NCB_W-1:0] div_rem_next;
  logic [1:0] div_take;
  logic [E_W-1:0] div_quotient;

  // row start positions
  logic [ROW_IDX_W:0] row_idx_q;
  logic [NCB_W-1:0] row_next_q;
  logic [NCB_W:0] row_sum;
  logic [QM_MAX-1:0][NCB_W-1:0] row_pos_q;
  logic [QM_MAX-1:0][NCB_W-1:0] row_wrap_q;
  logic [QM_MAX-1:0][NCB_W-1:0] row_fill_q;
  logic [QM_MAX-1:0] row_ahead_q;

  logic task_fire;
  logic start_load;
  logic pend_wr;
  logic harq_start;
  logic fetch_start;
  logic run_start;
  logic [NCB_W-1:0] prep_filler_start;
  logic [NCB_W-1:0] prep_fillers;
  logic [NCB_W-1:0] prep_free_length;
  logic [NCB_W+6:0] prep_n;

  // No task is taken while the unit is held in reset or the ring's HARQ order table is full. With
  // reads ahead, up to two tasks wait behind the soft buffer and the next one is taken once every
  // read of the youngest is issued.
  if (AHEAD) begin : g_ready_ahead
    assign task_ready_o = out_of_reset_q && (pend_cnt_q != 2'd2) && issue_idle_i && !order_full_i;
  end else begin : g_ready
    assign task_ready_o = out_of_reset_q && (pend_cnt_q == '0) && !order_full_i
        && ((phase_q == PH_IDLE) || (phase_q == PH_FIN));

    logic unused_idle;
    assign unused_idle = issue_idle_i;
  end
  assign task_fire = task_valid_i && task_ready_o;
  assign start_load = (phase_q == PH_IDLE) && (pend_cnt_q != '0);
  assign pend_wr = start_load ? (pend_cnt_q == 2'd2) : (pend_cnt_q == 2'd1);

  // parameters of the circular buffer
  assign prep_filler_start = NCB_W'(task_q.kp) - (NCB_W'(task_q.z) << 1);
  assign prep_fillers = NCB_W'(task_q.fillers);
  assign prep_free_length = NCB_W'(task_q.ncb) - prep_fillers;
  assign prep_n = task_q.bg ? (((NCB_W + 7)'(task_q.z) << 5) + ((NCB_W + 7)'(task_q.z) << 4)
                               + ((NCB_W + 7)'(task_q.z) << 1))
                            : (((NCB_W + 7)'(task_q.z) << 6) + ((NCB_W + 7)'(task_q.z) << 1));

  // divider, two quotient bits per cycle
  always_comb begin
    div_rem_shift[0] = {div_rem_q, div_dividend_q[E_W-1]};
    div_take[0] = (div_rem_shift[0] >= {1'b0, div_divisor_q});
    div_rem_next[0] = div_take[0] ? NCB_W'(div_rem_shift[0] - {1'b0, div_divisor_q})
                                  : NCB_W'(div_rem_shift[0]);
    div_rem_shift[1] = {div_rem_next[0], div_dividend_q[E_W-2]};
    div_take[1] = (div_rem_shift[1] >= {1'b0, div_divisor_q});
    div_rem_next[1] = div_take[1] ? NCB_W'(div_rem_shift[1] - {1'b0, div_divisor_q})
                                  : NCB_W'(div_rem_shift[1]);
  end

  assign div_quotient = {div_quotient_q, div_take[0], div_take[1]};

  assign row_sum = {1'b0, row_next_q} + {1'b0, div_rem_q};

  // LLR reads start once every HARQ base read is issued. Earlier LLR data could hold the read
  // slots that the base reads, which have to complete first, are waiting for.
  assign harq_start = !AHEAD && (phase_q == PH_LOAD) && (harq_q == HQ_WAIT) && harq_rd_clear_i
      && (setup_q != SU_PREP);
  assign fetch_start = (phase_q == PH_LOAD) && !fetch_started_q && (AHEAD || (harq_q == HQ_DONE));
  assign run_start = (phase_q == PH_LOAD) && !run_q && fetch_started_q && (harq_q == HQ_DONE)
      && (base_left_q == '0) && (setup_q == SU_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      setup_q <= SU_DONE;
      harq_q <= HQ_DONE;
      task_q <= '0;
      pend_q <= '0;
      pend_cnt_q <= '0;
      out_of_reset_q <= 1'b0;
      clear_q <= 1'b0;
      rows_load_q <= 1'b0;
      fetch_started_q <= 1'b0;
      run_q <= 1'b0;
      read_error_q <= 1'b0;
      base_left_q <= '0;
      base_row_q <= '0;
      filler_start_q <= '0;
      free_length_q <= '0;
      k0_free_q <= '0;
      fin_rows_q <= '0;
      harq_rows_q <= '0;
      columns_q <= '0;
      div_dividend_q <= '0;
      div_quotient_q <= '0;
      div_rem_q <= '0;
      div_divisor_q <= '0;
      div_step_q <= '0;
      row_idx_q <= '0;
      row_next_q <= '0;
      row_pos_q <= '0;
      row_wrap_q <= '0;
      row_fill_q <= '0;
      row_ahead_q <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      clear_q <= start_load;
      rows_load_q <= 1'b0;

      // task intake
      if (start_load) begin
        pend_q[0] <= pend_q[1];
      end
      if (task_fire) begin
        pend_q[pend_wr] <= task_i;
      end
      pend_cnt_q <= pend_cnt_q + 2'(task_fire) - 2'(start_load);

      // phases
      unique case (phase_q)
        PH_IDLE: begin
          if (start_load) begin
            phase_q <= PH_LOAD;
            task_q <= pend_q[0];
            setup_q <= SU_PREP;
            harq_q <= (pend_q[0].harq_combine && !AHEAD) ? HQ_WAIT : HQ_DONE;
            fetch_started_q <= 1'b0;
            run_q <= 1'b0;
            read_error_q <= 1'b0;
            // the base reads of a task read ahead are issued outside this context
            base_left_q <= (pend_q[0].harq_combine && AHEAD)
                ? ROWS_W'(((NCB_W + 1)'(pend_q[0].ncb) + (NCB_W + 1)'(FE_LANES - 1)) >> ROW_ENTRIES_W)
                : '0;
            base_row_q <= '0;
          end
        end
        PH_LOAD: begin
          if (acc_done_i) begin
            run_q <= 1'b0;
            phase_q <= PH_OFFER;
            read_error_q <= read_error_q || fetch_read_error_i;
          end else if (run_start) begin
            run_q <= 1'b1;
          end
        end
        PH_OFFER: begin
          if (fin_start_o) begin
            phase_q <= PH_FIN;
          end
        end
        PH_FIN: begin
          if (fin_done_i) begin
            phase_q <= PH_IDLE;
          end
        end
        default: phase_q <= PH_IDLE;
      endcase

      // HARQ base and LLR reads
      if (harq_start) begin
        harq_q <= HQ_ISSUE;
        base_left_q <= harq_rows_q;
      end else if ((harq_q == HQ_ISSUE) && harq_rd_issued_i) begin
        harq_q <= HQ_DONE;
      end
      if (base_beat_i) begin
        base_left_q <= base_left_q - 1'b1;
        base_row_q  <= base_row_q + 1'b1;
        if (base_error_i) begin
          read_error_q <= 1'b1;
        end
      end
      if (fetch_start) begin
        fetch_started_q <= 1'b1;
      end

      // setup: E / Qm, then (E / Qm) mod (Ncb - F), then the row start positions
      unique case (setup_q)
        SU_PREP: begin
          filler_start_q <= prep_filler_start;
          free_length_q  <= prep_free_length;
          if (task_q.k0 < prep_filler_start) begin
            k0_free_q <= task_q.k0;
          end else if (task_q.k0 < prep_filler_start + prep_fillers) begin
            // k0 on or inside a filler span that ends the buffer maps to the wrap point, so
            // start at zero to keep every row position below the free length
            k0_free_q <= (prep_filler_start == prep_free_length) ? '0 : prep_filler_start;
          end else begin
            k0_free_q <= task_q.k0 - prep_fillers;
          end
          fin_rows_q <= ROWS_W'((prep_n + (NCB_W + 7)'(FE_LANES - 1)) >> ROW_ENTRIES_W);
          harq_rows_q <= ROWS_W'(((NCB_W + 1)'(task_q.ncb) + (NCB_W + 1)'(FE_LANES - 1))
                                 >> ROW_ENTRIES_W);
          div_dividend_q <= task_q.e;
          div_divisor_q <= NCB_W'(task_q.qm);
          div_rem_q <= '0;
          div_step_q <= '0;
          setup_q <= SU_DIV;
        end
        SU_DIV, SU_MOD: begin
          div_dividend_q <= div_dividend_q << 2;
          div_quotient_q <= div_quotient[E_W-3:0];
          div_rem_q <= div_rem_next[1];
          div_step_q <= div_step_q + 1'b1;
          if (div_step_q == STEP_W'(E_W / 2 - 1)) begin
            div_step_q <= '0;
            if (setup_q == SU_DIV) begin
              columns_q <= div_quotient;
              div_dividend_q <= div_quotient;
              div_divisor_q <= free_length_q;
              div_rem_q <= '0;
              setup_q <= SU_MOD;
            end else begin
              row_idx_q <= '0;
              row_next_q <= k0_free_q;
              setup_q <= SU_ROWS;
            end
          end
        end
        SU_ROWS: begin
          row_pos_q[row_idx_q[ROW_IDX_W-1:0]] <= row_next_q;
          row_wrap_q[row_idx_q[ROW_IDX_W-1:0]] <= free_length_q - row_next_q;
          row_fill_q[row_idx_q[ROW_IDX_W-1:0]] <= filler_start_q - row_next_q;
          row_ahead_q[row_idx_q[ROW_IDX_W-1:0]] <= (task_q.fillers != '0)
              && (row_next_q < filler_start_q);
          row_next_q <= (row_sum >= {1'b0, free_length_q}) ? NCB_W'(row_sum - {1'b0, free_length_q})
                                                           : NCB_W'(row_sum);
          row_idx_q <= row_idx_q + 1'b1;
          if (row_idx_q == (ROW_IDX_W + 1)'(task_q.qm - 1'b1)) begin
            rows_load_q <= 1'b1;
            setup_q <= SU_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  assign task_o = task_q;
  assign loading_o = (phase_q == PH_LOAD);
  assign load_start_o = start_load;
  assign clear_o = clear_q;
  assign qm_o = task_q.qm;
  assign columns_o = columns_q;
  assign ncb_o = task_q.ncb;
  assign free_length_o = free_length_q;
  assign filler_start_o = filler_start_q;
  assign fillers_o = NCB_W'(task_q.fillers);
  assign fin_rows_o = fin_rows_q;
  assign harq_rows_o = harq_rows_q;
  assign rows_load_o = rows_load_q;
  assign row_pos_o = row_pos_q;
  assign row_wrap_o = row_wrap_q;
  assign row_fill_o = row_fill_q;
  assign row_ahead_o = row_ahead_q;

  assign fetch_start_o = fetch_start;
  assign fetch_run_start_o = run_start;
  assign fetch_run_o = run_q;
  assign harq_rd_start_o = harq_start;
  assign base_row_o = base_row_q;

  always_comb begin
    offer_task_o = task_q;
    offer_task_o.read_error = read_error_q;
    offer_task_o.harq_suppressed = read_error_q && task_q.harq_write;
  end

  // a write-back starts only once the previous one has sent its data
  assign offer_valid_o = (phase_q == PH_OFFER) && (!writeback_o || harq_wr_free_i);
  assign fin_start_o = offer_valid_o && offer_accept_i;
  assign writeback_o = task_q.harq_write && !read_error_q;
  assign harq_wr_start_o = fin_start_o && writeback_o;
  assign harq_wr_drop_o = fin_start_o && task_q.harq_write && !writeback_o;

endmodule
